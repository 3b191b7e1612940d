# Macro places of the layout

# Every register-file macro has its signal pins on M4 along one edge. Where a track of
# M3 or M5 runs across a pin close to the macro edge, the router drops its via there
# and the landing reaches the macro's own M4 supply pins, which it cannot clear. We
# therefore keep the placer's arrangement and put every pin edge in the one phase of
# the M3 (0.036 um) and M5 (0.048 um) track grids that routed clean: x mod 0.144 is
# 0.124 for a pin edge on the left and 0.044 for one on the right, so the nearest M5
# track lies 0.016 um and the nearest M3 track 0.007 or 0.001 um outside the edge.
set macro_places {
  {u_backend.u_canceller.u_delay.gen_banked.gen_bank\[0\].gen_column\[0\].gen_128x64.u_macro} 89.836 233.976 MX
  {u_backend.u_canceller.u_delay.gen_banked.gen_bank\[1\].gen_column\[0\].gen_128x64.u_macro} 124.164 200.664 R180
  {u_backend.u_canceller.u_delay.gen_banked.gen_bank\[2\].gen_column\[0\].gen_128x64.u_macro} 108.700 200.664 MX
  {u_backend.u_canceller.u_delay.gen_banked.gen_bank\[3\].gen_column\[0\].gen_128x64.u_macro} 145.332 201.432 R180
  {u_backend.u_canceller.u_delay.gen_banked.gen_bank\[4\].gen_column\[0\].gen_128x64.u_macro} 183.204 201.432 R180
  {u_backend.u_canceller.u_delay.gen_banked.gen_bank\[5\].gen_column\[0\].gen_128x64.u_macro} 127.276 234.552 MX
  {u_backend.u_canceller.u_delay.gen_banked.gen_bank\[6\].gen_column\[0\].gen_128x64.u_macro} 174.220 201.432 MX
  {u_backend.u_canceller.u_delay.gen_banked.gen_bank\[7\].gen_column\[0\].gen_128x64.u_macro} 108.700 234.552 MX
  {u_backend.u_canceller.u_ring.u_entries.gen_banked.gen_bank\[0\].gen_column\[0\].gen_128x64.u_macro} 227.988 334.176 MY
  {u_backend.u_canceller.u_ring.u_entries.gen_banked.gen_bank\[0\].gen_column\[1\].gen_128x64.u_macro} 200.716 334.176 R0
  {u_backend.u_canceller.u_ring.u_entries.gen_banked.gen_bank\[1\].gen_column\[0\].gen_128x64.u_macro} 219.292 332.448 R0
  {u_backend.u_canceller.u_ring.u_entries.gen_banked.gen_bank\[1\].gen_column\[1\].gen_128x64.u_macro} 219.292 366.336 R0
  {u_backend.u_canceller.u_taps.u_ram.gen_banked.gen_bank\[0\].gen_column\[0\].gen_128x64.u_macro} 126.700 336.240 R0
  {u_backend.u_canceller.u_taps.u_ram.gen_banked.gen_bank\[0\].gen_column\[1\].gen_128x64.u_macro} 108.700 268.464 R0
  {u_backend.u_canceller.u_taps.u_ram.gen_banked.gen_bank\[1\].gen_column\[0\].gen_128x64.u_macro} 108.268 336.240 R0
  {u_backend.u_canceller.u_taps.u_ram.gen_banked.gen_bank\[1\].gen_column\[1\].gen_128x64.u_macro} 115.324 302.352 R0
  {u_backend.u_canceller.u_taps.u_ram.gen_banked.gen_bank\[2\].gen_column\[0\].gen_128x64.u_macro} 89.692 336.240 R0
  {u_backend.u_canceller.u_taps.u_ram.gen_banked.gen_bank\[2\].gen_column\[1\].gen_128x64.u_macro} 89.692 302.352 R0
  {u_backend.u_canceller.u_taps.u_ram.gen_banked.gen_bank\[3\].gen_column\[0\].gen_128x64.u_macro} 145.276 336.240 R0
  {u_backend.u_canceller.u_taps.u_ram.gen_banked.gen_bank\[3\].gen_column\[1\].gen_128x64.u_macro} 90.124 268.464 R0
  {u_backend.u_canceller.u_taps.u_ram.gen_banked.gen_bank\[4\].gen_column\[0\].gen_128x64.u_macro} 172.404 334.176 MY
  {u_backend.u_canceller.u_taps.u_ram.gen_banked.gen_bank\[4\].gen_column\[1\].gen_128x64.u_macro} 127.276 268.464 R0
  {u_backend.u_canceller.u_taps.u_ram.gen_banked.gen_bank\[5\].gen_column\[0\].gen_128x64.u_macro} 163.708 334.176 R0
  {u_backend.u_canceller.u_taps.u_ram.gen_banked.gen_bank\[5\].gen_column\[1\].gen_128x64.u_macro} 135.484 302.352 R0
  {u_backend.u_dma.u_buffer.u_data_ram.gen_macro.gen_column\[0\].gen_64x64.u_macro} 519.060 183.608 R180
  {u_backend.u_dma.u_buffer.u_data_ram.gen_macro.gen_column\[1\].gen_64x64.u_macro} 500.196 183.608 R180
  {u_backend.u_dma.u_header_ram.gen_macro.gen_column\[0\].gen_32x46.u_macro} 427.708 258.240 R0
  {u_backend.u_dma.u_header_ram.gen_macro.gen_column\[1\].gen_32x46.u_macro} 448.476 231.336 R180
  {u_backend.u_dma.u_header_ram.gen_macro.gen_column\[2\].gen_32x46.u_macro} 445.404 214.152 R180
  {u_backend.u_dma.u_header_ram.gen_macro.gen_column\[3\].gen_32x46.u_macro} 506.268 251.376 MY
  {u_backend.u_frame_sync.u_ring.gen_macro.gen_column\[0\].gen_256x64.u_macro} 425.932 59.160 MX
  {u_backend.u_matched_filter.u_ram.gen_macro.gen_column\[0\].gen_2048x39.u_macro} 49.026 209.408 R180
  {u_backend.u_matched_filter.u_ram.gen_macro.gen_column\[1\].gen_2048x39.u_macro} 17.634 209.408 R180
  {u_backend.u_payload.u_buffer.gen_macro.gen_column\[0\].gen_256x256.u_macro} 503.692 98.664 MX
  {u_backend.u_timing.u_buffer.gen_macro.gen_column\[0\].gen_2048x39.u_macro} 178.194 370.832 R180
  {u_backend.u_timing.u_buffer.gen_macro.gen_column\[1\].gen_2048x39.u_macro} 142.242 370.832 R180
  {u_frontend.u_chan_filter.u_ram.gen_macro.gen_column\[0\].gen_2048x39.u_macro} 99.810 33.776 R180
  {u_frontend.u_chan_filter.u_ram.gen_macro.gen_column\[1\].gen_2048x39.u_macro} 68.370 34.592 R180
}

foreach {name x y orientation} $macro_places {
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation -exact
}

# Soft halo on the pin side
# The macro placer gives no halo to macros that are placed before it runs, so we keep
# cells out of the pin channel here, as wide as the first value of MACRO_PLACE_HALO.
set block [ord::get_db_block]
set halo [ord::microns_to_dbu [lindex $::env(MACRO_PLACE_HALO) 0]]
foreach {name x y orientation} $macro_places {
  set inst [$block findInst $name]
  set box [$inst getBBox]
  set left [$box xMin]
  set right [$box xMax]
  if {$orientation in {R0 MX}} {
    set left [expr {$left - $halo}]
  } else {
    set right [expr {$right + $halo}]
  }
  set blockage [odb::dbBlockage_create $block $left [$box yMin] $right [$box yMax] $inst]
  $blockage setSoft
}
