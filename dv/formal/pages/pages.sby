[options]
mode prove

[engines]
abc pdr

[script]
# The strobe counts and the selectors carry data only, so they are left as black boxes
read_slang -DFORMAL -I. vy_pkg.sv vy_ram_1r1w.sv vy_sel6of16.sv vy_ingest_strobe.sv vy_ingest_llr.sv vy_ingest.sv vy_sched_ctrl.sv vy_pages_harness.sv --top vy_pages_harness --blackboxed-module vy_ram_1r1w --blackboxed-module vy_sel6of16
prep -top vy_pages_harness
flatten
opt_clean

[files]
../../../rtl/pkg/vy_pkg.sv
../../../rtl/common/vy_assert.svh
../../../rtl/common/vy_ram_1r1w.sv
../../../rtl/common/vy_sel6of16.sv
../../../rtl/ingest/vy_ingest_strobe.sv
../../../rtl/ingest/vy_ingest_llr.sv
../../../rtl/ingest/vy_ingest.sv
../../../rtl/sched/vy_sched_ctrl.sv
vy_pages_harness.sv
