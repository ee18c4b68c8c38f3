# vy_sel6of16 at 7 candidates. The selector is a two-stage feed-forward pipeline with
# an enable, so every output is a function of the inputs of its last two enabled
# cycles. A BMC from reset to depth 5 therefore checks every output that can appear:
# the first one loaded after reset is checked in step 4, because a clocked check
# samples one step late, and later steps only repeat that window. The contract task
# assumes the rank steps, which the ranks task proves.
[tasks]
contract
ranks

[options]
mode bmc
depth 5

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I. vy_pkg.sv vy_sel6of16.sv vy_sel6of16_contract.sv vy_sel6of16_ranks.sv vy_sel6of16_harness.sv --top vy_sel6of16_harness -G Cands=7 --unroll-limit 20000
prep -top vy_sel6of16_harness
contract: chformal -assert2assume c:u_ranks.*
ranks: chformal -assert -remove c:u_contract.*
opt_clean

[files]
../../../rtl/pkg/vy_pkg.sv
../../../rtl/common/vy_assert.svh
../../../rtl/common/vy_sel6of16.sv
vy_sel6of16_contract.sv
vy_sel6of16_ranks.sv
vy_sel6of16_harness.sv
