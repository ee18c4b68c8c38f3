# vy_ecn in three steps, each a complete bounded proof: the ECN is a four-stage
# feed-forward pipeline, so from reset every output that can appear is checked by
# step 6 (valid_o is first set in step 5, and a clocked check samples one step
# late). Later steps only repeat the same window with other inputs.
[tasks]
rows
count
output
cover

[options]
rows: mode bmc
rows: depth 7
count: mode bmc
count: depth 7
output: mode bmc
output: depth 7
cover: mode cover
cover: depth 7

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I. vy_pkg.sv vy_sel6of16.sv vy_ecn.sv vy_sel6of16_contract.sv vy_ecn_invariants.sv vy_ecn_harness.sv --top vy_ecn_harness --blackboxed-module vy_sel6of16
prep -top vy_ecn_harness
# The selector is replaced by free outputs that follow its proved contract
cutpoint -blackbox
chformal -remove c:u_contract.a_select
chformal -assert2assume c:u_contract.*
rows: chformal -assert -remove c:u_invariants.a_ecn_enough_present c:u_invariants.a_ecn_distinct c:u_invariants.a_ecn_ordered c:u_invariants.a_ecn_first_zero
count: chformal -assert2assume c:u_invariants.a_ecn_row_present
count: chformal -assert -remove c:u_invariants.a_ecn_distinct c:u_invariants.a_ecn_ordered c:u_invariants.a_ecn_first_zero
output: chformal -assert2assume c:u_invariants.a_ecn_row_present c:u_invariants.a_ecn_enough_present
cover: chformal -assert -remove
opt_clean

[files]
../../../rtl/pkg/vy_pkg.sv
../../../rtl/common/vy_assert.svh
../../../rtl/common/vy_sel6of16.sv
../../../rtl/cnp/vy_ecn.sv
../sel/vy_sel6of16_contract.sv
vy_ecn_invariants.sv
vy_ecn_harness.sv
