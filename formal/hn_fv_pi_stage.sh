#!/usr/bin/env bash
# Stages the PI engine proof with 2 slots and 2 request handles a lane. The
# sizes are package constants without a define, so the two packages are copied
# with those lines changed, after checking that each line is still there.
# Argument: staging folder.
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/.." && pwd)
mkdir -p "$1" && dest=$(cd "$1" && pwd)
mkdir -p "$dest/src"
cd "$root"
cp rtl/common/hn_assert.svh rtl/common/hn_ram_view.svh rtl/common/hn_rr_pick.sv rtl/common/hn_fifo.sv \
  rtl/common/hn_ram_1r1w.sv rtl/pi/hn_pi_crc_line.sv rtl/pi/hn_pi_seq.sv rtl/pi/hn_pi_pass.sv \
  rtl/pi/hn_pi_lane.sv rtl/pi/hn_pi.sv formal/hn_fv_assert.svh formal/hn_fv_pi_pkg.sv \
  formal/hn_fv_pi_lane_model.sv formal/hn_fv_pi_lane.sv formal/hn_fv_pi.sv "$dest/src/" || exit 1
cp formal/hn_fv_pi.sby "$dest/" || exit 1

stage() {
  local file=$1 old=$2 new=$3
  grep -qF "$old" "$file" || { echo "$file no longer holds: $old"; exit 1; }
  sed "s/$old/$new/" "$file" >"$dest/src/$(basename "$file")"
  grep -qF "$new" "$dest/src/$(basename "$file")" || { echo "$file: $new not written"; exit 1; }
}
stage rtl/hn_pkg.sv "localparam int unsigned PiSlots = 32;" "localparam int unsigned PiSlots = 2;"
stage rtl/pi/hn_pi_pkg.sv "localparam int unsigned HandleW = 2;" "localparam int unsigned HandleW = 1;"
