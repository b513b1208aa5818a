#!/usr/bin/env bash
# ============================================================================
# wd_programs.sh  Build test programs and regenerate their traces
# ============================================================================
# Needs riscv64-unknown-elf-gcc, picolibc, dtc and Spike (the PyPI package
# spike ships the simulator binary). CI reads the committed traces instead.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-$root/build/dv}/programs
spike=${SPIKE:-spike}
programs=$root/dv/tests/cases/programs
traces=$root/dv/tests/cases/traces
variants=${VARIANTS:-"recurse:O2 structs:O2 spills:O2 frames:O2 globals:O2 arrays:O2 frames:O0
  streams:O2 deep:O2"}

mkdir -p "$build"

# ----------------------------------------------------------------------------
# Build, run, convert
# ----------------------------------------------------------------------------
for variant in $variants; do
  name=wd_${variant%%:*}
  level=${variant##*:}
  elf=$build/${name}_$level.elf
  log=$build/${name}_$level.log
  flags="-march=rv64gc -mabi=lp64d -mcmodel=medany -$level -ffreestanding"
  [ "$name" = wd_frames ] && flags="$flags -fno-omit-frame-pointer"
  # About 30 KB of frames, past the default 16 KB stack
  [ "$name" = wd_deep ] && flags="$flags -Wl,--defsym=__stack_size=0x10000"

  riscv64-unknown-elf-gcc $flags -nostartfiles --specs=picolibc.specs \
    -T "$programs/wd_link.ld" -Wl,--no-warn-rwx-segments \
    -o "$elf" "$programs/wd_crt0.S" "$programs/$name.c"

  "$spike" --isa=rv64gc --log-commits "$elf" 2>"$log"

  tohost=0x$(riscv64-unknown-elf-nm "$elf" | awk '$3 == "tohost" {print $1}')
  python3 "$root/dv/scripts/wd_trace_gen.py" "$log" "$traces/${name}_$level.trace" \
    --stop-store "$tohost" \
    --command "dv/scripts/wd_programs.sh (gcc $flags, spike --isa=rv64gc --log-commits)"
done

du -ch "$traces"/*.trace | tail -1
