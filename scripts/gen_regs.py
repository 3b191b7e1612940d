#!/usr/bin/env python3
"""Register description of lappet-rx and its generator.

Writes rtl/pkg/lrx_regs_pkg.sv, sw/lrx_regs.h and doc/registers.rst from the
table below. Run from the repository root: python3 scripts/gen_regs.py
With --check DIR it writes into DIR instead, for comparison with the committed files.
"""
import os
import sys

NUM_CHANNELS = 16

# name, offset, access, count, stride, fields, description
# access: RW, RO, W1C, RC (read-only, write clears)
# field: (name, lsb, width, reset, description)
REGISTERS = [
    ("ID", 0x000, "RO", 1, 0, [("VALUE", 0, 32, 0x4C525804, "Block identifier and revision")],
     "Block identifier. Bits 31:8 read LRX in ASCII and bits 7:0 the revision, 1 for release 1.0, 2 for release 1.1, 3 for release 1.2 and 4 for release 1.3."),
    ("CHAN_ENABLE", 0x004, "RW", 1, 0, [("ENABLE", 0, 16, 0, "Channel enables, bit n is channel n")],
     "Channel enables. A rising enable clears the channel's state from the tuner to the frame sync. "
     "It keeps the channel's counters, which only reset and a read clear, its ring indices and its record sequence numbers."),
    ("DMA_CTRL", 0x008, "RW", 1, 0, [("ENABLE", 0, 1, 0, "DMA enable")],
     "DMA control."),
    ("DMA_STATUS", 0x00C, "RO", 1, 0, [("IDLE", 0, 1, 1, "Nothing open, parked or outstanding")],
     "DMA status."),
    ("RAMP_DELTA", 0x010, "RW", 1, 0, [("VALUE", 0, 16, 0x04C0, "Ramp threshold above the noise floor, power units")],
     "Burst detector ramp threshold."),
    ("SQUELCH_OPEN", 0x014, "RW", 1, 0, [("VALUE", 0, 16, 0x1000, "Squelch open level, power units")],
     "Squelch open level."),
    ("SQUELCH_CLOSE", 0x018, "RW", 1, 0, [("VALUE", 0, 16, 0x0E00, "Squelch close level, power units")],
     "Squelch close level."),
    ("SQUELCH_HANG", 0x01C, "RW", 1, 0, [("SAMPLES", 0, 16, 16, "Hang time in samples")],
     "Squelch hang time."),
    ("BRIDGE_TIME", 0x020, "RW", 1, 0, [("SAMPLES", 0, 16, 256, "Bridge time in samples")],
     "Time the squelch must stay closed before a channel with an open frame is armed again."),
    ("NOISE_SHIFT", 0x024, "RW", 1, 0, [("SHIFT", 0, 4, 8, "Noise floor time constant, 2**SHIFT samples")],
     "Noise floor averaging."),
    ("SYNC_THRESHOLD", 0x028, "RW", 1, 0, [("VALUE", 0, 9, 192, "Sync correlation threshold")],
     "Sync correlator threshold."),
    ("SEARCH_LENGTH", 0x02C, "RW", 1, 0, [("SYMBOLS", 0, 8, 64, "Search length in symbols")],
     "Sync search length after a burst start or a frame end."),
    ("IRQ_STATUS", 0x030, "W1C", 1, 0, [
        ("RECORDS", 0, 1, 0, "Coalesced record completion"),
        ("HEADER_ERROR", 1, 1, 0, "Error response to a header write while HDR_ERR.VALID is clear"),
        ("BUS_ERROR", 2, 1, 0, "Error response to any write"),
        ("INPUT_OVERRUN", 3, 1, 0, "ADC valid closer than the minimum spacing"),
    ], "Interrupt status, write one to clear."),
    ("IRQ_ENABLE", 0x034, "RW", 1, 0, [("MASK", 0, 4, 0, "Enable per IRQ_STATUS bit")],
     "Interrupt enables. The interrupt output is registered and follows the enabled status bits one cycle later."),
    ("IRQ_COUNT", 0x038, "RW", 1, 0, [("RECORDS", 0, 8, 1, "Records per coalesced interrupt, 0 disables")],
     "Interrupt coalescing count."),
    ("IRQ_TIMEOUT", 0x03C, "RW", 1, 0, [("CYCLES", 0, 24, 0, "Coalescing timeout in cycles, 0 disables")],
     "Interrupt coalescing timeout."),
    ("HDR_ERR", 0x040, "W1C", 1, 0, [
        ("VALID", 0, 1, 0, "A header write error is latched, write one to clear"),
        ("CHANNEL", 4, 4, 0, "Channel of the failed header"),
        ("INDEX", 16, 16, 0, "Ring index of the failed header's slot"),
    ], "First header write error since the last clear."),
    ("HDR_ERR_SEQ", 0x044, "RO", 1, 0, [("SEQUENCE", 0, 32, 0, "Record sequence number of the failed header")],
     "Sequence number of the latched header write error."),
    ("ANT_ENABLE", 0x048, "RW", 1, 0, [
        ("A", 0, 16, 0xFFFF, "Antenna A enables, bit n is channel n"),
        ("B", 16, 16, 0, "Antenna B enables, bit n is channel n"),
    ], "Antenna enables. An antenna takes part only on an enabled channel, and a rising enable restarts its noise floor."),
    ("ERASURE_CTRL", 0x04C, "RW", 1, 0, [
        ("ENABLE", 0, 1, 0, "Erasure decoding enable"),
        ("THRESHOLD", 4, 4, 2, "Bytes of reliability below this are erasure candidates"),
        ("MAX", 8, 3, 4, "Most candidates per codeword, 1 to 5. A write of 0 stores 1, a write above 5 stores 5"),
    ], "Erasure decoding. A channel samples the fields when its frame opens and keeps them to the end of the frame."),
    ("CANCEL_STEP", 0x050, "RW", 1, 0, [
        ("FAST", 0, 5, 4, "Fast step, normalized LMS step of about 2**-(FAST+1)"),
        ("SLOW", 8, 5, 10, "Slow step, used while the victim's own signal may be present"),
    ], "Interference canceller step sizes, read at every sample."),
    ("CANCEL_STATUS", 0x054, "W1C", 1, 0, [
        ("SATURATED", 0, 16, 0, "A victim output of channel n was saturated, bit n is channel n"),
    ], "Interference canceller status, write one to clear."),
    ("PHASE_INC", 0x100, "RW", NUM_CHANNELS, 4, [("VALUE", 0, 32, 0, "NCO increment, f / 25.2 MHz * 2**32")],
     "Tuner phase increment of channel n. Every write also clears the canceller taps of each victim of which channel n is the victim or the source."),
    ("CANCEL_CTRL", 0x140, "RW", NUM_CHANNELS, 4, [
        ("ENABLE", 0, 1, 0, "Channel n is a victim of the interference canceller"),
        ("SOURCE", 4, 4, 0, "Source channel whose leakage is cancelled"),
    ], "Interference canceller setting of channel n, taken when the channel's enable rises."),
    ("RING_BASE", 0x200, "RW", NUM_CHANNELS, 0x20, [("ADDRESS", 0, 32, 0, "Ring base address, 2 KB aligned")],
     "Host ring base of channel n. Writable only while the DMA is disabled and idle."),
    ("RING_SIZE", 0x204, "RW", NUM_CHANNELS, 0x20, [("LOG2_SLOTS", 0, 4, 0, "Ring size, 2**LOG2_SLOTS slots, 0 to 8")],
     "Host ring size of channel n. Writable only while the DMA is disabled and idle."),
    ("RING_FREE", 0x208, "RW", NUM_CHANNELS, 0x20, [("INDEX", 0, 16, 0, "Slots consumed by the host")],
     "Free index of channel n, written by the host."),
    ("RING_ALLOC", 0x20C, "RO", NUM_CHANNELS, 0x20, [("INDEX", 0, 16, 0, "Slots allocated by the DMA")],
     "Allocation index of channel n."),
    ("RING_DONE", 0x210, "RO", NUM_CHANNELS, 0x20, [("INDEX", 0, 16, 0, "Header writes answered")],
     "Completion index of channel n."),
    ("CNT_BURSTS", 0x400, "RC", NUM_CHANNELS, 0x40, [("COUNT", 0, 32, 0, "Burst starts")],
     "Burst starts on channel n."),
    ("CNT_LOCKS", 0x404, "RC", NUM_CHANNELS, 0x40, [("COUNT", 0, 32, 0, "Accepted syncs")],
     "Accepted syncs (locks) on channel n."),
    ("CNT_RECORDS", 0x408, "RC", NUM_CHANNELS, 0x40, [("COUNT", 0, 32, 0, "Records completed")],
     "Records whose header write was answered, on channel n."),
    ("CNT_CRC_FAIL", 0x40C, "RC", NUM_CHANNELS, 0x40, [("COUNT", 0, 32, 0, "Header CRC or length failures")],
     "Sync candidates dropped by the header check on channel n."),
    ("CNT_CAND_OVERFLOW", 0x410, "RC", NUM_CHANNELS, 0x40, [("COUNT", 0, 32, 0, "Candidates dropped by a full queue")],
     "Candidate queue overflows on channel n."),
    ("CNT_RING_FULL", 0x414, "RC", NUM_CHANNELS, 0x40, [("COUNT", 0, 32, 0, "Frames dropped at lock")],
     "Frames dropped because the ring was full or the DMA disabled, channel n."),
    ("CNT_OVERRUN", 0x418, "RC", NUM_CHANNELS, 0x40, [("COUNT", 0, 32, 0, "Frames closed by an overrun")],
     "Frames closed as overrun on channel n."),
    ("CNT_ABORTED", 0x41C, "RC", NUM_CHANNELS, 0x40, [("COUNT", 0, 32, 0, "Frames aborted by a burst start or a channel disable")],
     "Frames closed as aborted by a burst start or a channel disable on channel n. A record closed by a DMA disable is not counted."),
    ("CNT_FAILED_CW", 0x420, "RC", NUM_CHANNELS, 0x40, [("COUNT", 0, 32, 0, "Failed codewords")],
     "Codewords the decoder failed on channel n."),
    ("CNT_BUS_ERROR", 0x424, "RC", NUM_CHANNELS, 0x40, [("COUNT", 0, 32, 0, "Error responses")],
     "Error responses to writes of channel n."),
    ("CNT_ERRATA_CW", 0x428, "RC", NUM_CHANNELS, 0x40, [("COUNT", 0, 32, 0, "Codewords corrected by the errata decode")],
     "Codewords corrected by the errata decode on channel n."),
    ("CNT_CONFLICT", 0x42C, "RC", NUM_CHANNELS, 0x40, [("COUNT", 0, 32, 0, "Codewords failed by a conflict")],
     "Codewords failed because the errors-only and errata decodes disagreed, channel n."),
]

HEADER_LINE = "Generated by scripts/gen_regs.py from its register table. Do not edit."


def sv_package():
    lines = [f"// {HEADER_LINE}", "package lrx_regs_pkg;", ""]
    for name, offset, access, count, stride, fields, _ in REGISTERS:
        lines.append(f"  localparam logic [11:0] ADDR_{name} = 12'h{offset:03X};")
        if count > 1:
            lines.append(f"  localparam int unsigned STRIDE_{name} = {stride};")
        for fname, lsb, width, reset, _ in fields:
            base = f"{name}_{fname}"
            lines.append(f"  localparam int unsigned {base}_LSB = {lsb};")
            lines.append(f"  localparam int unsigned {base}_WIDTH = {width};")
            lines.append(f"  localparam logic [{width - 1}:0] {base}_RESET = {width}'h{reset:X};")
        lines.append("")
    lines.append("endpackage")
    return "\n".join(lines) + "\n"


def c_header():
    lines = [f"/* {HEADER_LINE} */", "#ifndef LRX_REGS_H", "#define LRX_REGS_H", "",
             f"#define LRX_NUM_CHANNELS {NUM_CHANNELS}u", ""]
    for name, offset, access, count, stride, fields, desc in REGISTERS:
        lines.append(f"/* {desc} ({access}) */")
        if count > 1:
            lines.append(f"#define LRX_{name}(n) (0x{offset:03X}u + (n) * 0x{stride:X}u)")
        else:
            lines.append(f"#define LRX_{name} 0x{offset:03X}u")
        for fname, lsb, width, reset, _ in fields:
            mask = ((1 << width) - 1) << lsb
            lines.append(f"#define LRX_{name}_{fname}_SHIFT {lsb}u")
            lines.append(f"#define LRX_{name}_{fname}_MASK 0x{mask:08X}u")
        lines.append("")
    lines.append("#endif")
    return "\n".join(lines) + "\n"


def rst_table():
    out = [f".. {HEADER_LINE}", "",
           "======  ==================  ======  =======  ================================================",
           "Offset  Register            Access  Count    Fields (bits, reset)",
           "======  ==================  ======  =======  ================================================"]
    for name, offset, access, count, stride, fields, _ in REGISTERS:
        where = f"0x{offset:03X}" + ("" if count == 1 else "")
        cnt = "1" if count == 1 else f"{count}/{stride:#x}"
        first = True
        for fname, lsb, width, reset, _ in fields:
            bits = f"{lsb + width - 1}:{lsb}" if width > 1 else f"{lsb}"
            text = f"{fname} [{bits}], 0x{reset:X}"
            if first:
                out.append(f"{where:<6}  {name:<18}  {access:<6}  {cnt:<7}  {text}")
                first = False
            else:
                out.append(f"{'':<6}  {'':<18}  {'':<6}  {'':<7}  {text}")
    out.append("======  ==================  ======  =======  ================================================")
    out.append("")
    out.append("A count of n/stride means n copies, one per channel, at offset + channel * stride.")
    out.append("")
    for name, offset, access, count, stride, fields, desc in REGISTERS:
        out.append(f"``{name}``")
        out.append(f"   {desc}")
        for fname, lsb, width, reset, fdesc in fields:
            out.append(f"   ``{fname}``: {fdesc}.")
        out.append("")
    return "\n".join(out)


def main():
    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    dest = {"sv": os.path.join(root, "rtl/pkg/lrx_regs_pkg.sv"),
            "c": os.path.join(root, "sw/lrx_regs.h"),
            "rst": os.path.join(root, "doc/registers.rst")}
    if len(sys.argv) == 3 and sys.argv[1] == "--check":
        os.makedirs(sys.argv[2], exist_ok=True)
        dest = {k: os.path.join(sys.argv[2], os.path.basename(v)) for k, v in dest.items()}
    for key, text in (("sv", sv_package()), ("c", c_header()), ("rst", rst_table())):
        with open(dest[key], "w") as handle:
            handle.write(text)


if __name__ == "__main__":
    main()
