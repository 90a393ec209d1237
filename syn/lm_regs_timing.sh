#!/usr/bin/env bash
# Timing estimate of lm_regs alone on ASAP7 at the slow corner.
# Usage from the repository root, with FLOW_HOME set: syn/lm_regs_timing.sh [OUT_DIR]
set -euo pipefail

out=${1:-build/timing}
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$out/lib"

# LIBRARIES
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120; do
  zcat "$lib_dir/asap7sc7p5t_$name.lib.gz" > "$out/lib/asap7sc7p5t_$name.lib"
done
seq_lib=$out/lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
cp "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$seq_lib"
liberty_args=""
for lib in "$out"/lib/*.lib; do
  liberty_args="$liberty_args -liberty $lib"
done
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"

# SYNTHESIS
# ABC fails when yosys runs a Tcl script here, so the passes are given inline.
# Flops are named after the register they hold, so the reports can group them.
files="rtl/common/lm_pkg.sv rtl/regs/lm_regs_pkg.sv rtl/lib/lm_first_set.sv syn/lm_clk_gate.sv
  rtl/lib/lm_clk_gate_bank.sv rtl/regs/lm_regs_apb.sv rtl/regs/lm_regs_time.sv rtl/regs/lm_regs_cfg_decode.sv
  rtl/regs/lm_regs_cfg_write_sense.sv rtl/regs/lm_regs_cfg_write_power.sv rtl/regs/lm_regs_cfg_write_vf.sv
  rtl/regs/lm_regs_cfg_write.sv rtl/regs/lm_regs_cfg_read.sv rtl/regs/lm_regs_cfg.sv
  rtl/regs/lm_regs_check.sv rtl/regs/lm_regs_stat.sv rtl/regs/lm_regs_count.sv
  rtl/regs/lm_regs.sv"
yosys -q -l "$out/synth.log" -p "
  read_slang --top lm_regs $(echo $files);
  hierarchy -check -top lm_regs;
  synth -top lm_regs;
  rename -wire t:\$_DFF*;
  read_liberty -lib $seq_lib;
  dfflibmap -liberty $seq_lib $dont_use;
  opt_clean;
  abc -D 1876 $liberty_args $dont_use;
  opt_clean;
  hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L;
  setundef -zero;
  splitnets -ports;
  opt_clean -purge;
  stat;
  write_verilog -noattr -noexpr -nohex -nodec $out/lm_regs_netlist.v"

# PLACEMENT AND TIMING
TIMING_DIR=$out openroad -exit -no_init -threads 2 syn/lm_regs_place.tcl > "$out/place.log"
grep -v "STA-1212" "$out/place.log" | grep -E "^(STAGE|GROUP|wns|tns)|slack \("
