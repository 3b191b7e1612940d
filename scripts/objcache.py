#!/usr/bin/env python3
"""Compiler wrapper that keeps every object it compiles, keyed by its preprocessed source.

Verilator's makefiles put $(OBJCACHE) in front of every compile, so the
Makefile points OBJCACHE here. A compile whose preprocessed text and options
were seen before copies the kept object instead of compiling again: the
Verilator run-time files that every simulation build compiles, and in the fault
rows the test benches, reference models and model files that the fault does not
change. The key leaves out the output names and the -I folders (the
preprocessed text already says what they gave), so copies of the tree in other
folders share the objects. Anything but a plain compile (-c) runs unchanged.
With OBJCACHE_LOG set, every compile appends a line to that file: hit or miss,
processor seconds of this call (start, preprocessing and compile or copy), the
source's name and the object's folder.
"""

import hashlib
import os
import shutil
import subprocess
import sys
import tempfile

# Options whose value names a file or folder and not the code
PATH_OPTIONS = {"-o", "-MF", "-MT", "-MQ", "-I", "-iquote", "-isystem", "-idirafter"}


def split(command):
    """The source, the object and the options that make the key."""
    source = output = None
    key = []
    index = 0
    while index < len(command):
        word = command[index]
        if word in PATH_OPTIONS:
            if word == "-o":
                output = command[index + 1]
            index += 2
            continue
        if any(word.startswith(option) and len(word) > len(option) for option in PATH_OPTIONS
               if option.startswith("-I") or option.startswith("-M")):
            index += 1
            continue
        if not word.startswith("-") and word.endswith((".cpp", ".cc", ".c")):
            source = word
        else:
            key.append(word)
        index += 1
    return source, output, key


def preprocess(command, output):
    """Preprocessed text without line markers; writes the .d file as the compile would."""
    words = []
    skip = False
    for index, word in enumerate(command):
        if skip:
            skip = False
            continue
        if word == "-o":
            skip = True
            continue
        # Verilator's -include of a precompiled header names only the .gch
        # (V<top>__pch.h.fast.gch). The preprocessor reads the header it came from.
        if index > 0 and command[index - 1] == "-include" and not os.path.exists(word) \
                and os.path.exists(word + ".gch") and word.endswith((".fast", ".slow")):
            word = word[:-len(".fast")]
        words.append("-E" if word == "-c" else word)
    if "-MMD" in words or "-MD" in words:
        words += ["-MT", output, "-MF", os.path.splitext(output)[0] + ".d"]
    result = subprocess.run(words + ["-P"], capture_output=True)
    if result.returncode != 0:
        return None
    return result.stdout


def record(outcome, source, output):
    log = os.environ.get("OBJCACHE_LOG")
    if not log:
        return
    times = os.times()
    seconds = times.user + times.system + times.children_user + times.children_system
    folder = os.path.dirname(os.path.abspath(output))
    with open(log, "a", encoding="utf-8") as handle:
        handle.write(f"{outcome} {seconds:.2f} {os.path.basename(source)} {folder}\n")


def main():
    command = sys.argv[1:]
    cache = os.environ.get("OBJCACHE_DIR")
    if not command or "-c" not in command or not cache:
        os.execvp(command[0], command)
    source, output, options = split(command[1:])
    if source is None:
        os.execvp(command[0], command)
    if output is None:
        output = os.path.splitext(os.path.basename(source))[0] + ".o"
    text = preprocess(command, output)
    if text is None:
        os.execvp(command[0], command)

    digest = hashlib.sha256()
    digest.update(os.path.realpath(shutil.which(command[0]) or command[0]).encode())
    digest.update("\0".join(options).encode())
    digest.update(b"\0")
    digest.update(text)
    kept = os.path.join(cache, digest.hexdigest() + ".o")
    if os.path.exists(kept):
        shutil.copyfile(kept, output)
        record("hit", source, output)
        return 0

    code = subprocess.run(command).returncode
    record("miss", source, output)
    if code == 0:
        # Write under a temporary name first, so that a build running beside
        # this one never copies half an object
        os.makedirs(cache, exist_ok=True)
        handle, temporary = tempfile.mkstemp(dir=cache, suffix=".tmp")
        os.close(handle)
        shutil.copyfile(output, temporary)
        os.replace(temporary, kept)
    return code


if __name__ == "__main__":
    sys.exit(main())
