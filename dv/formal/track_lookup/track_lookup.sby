# vy_track_lookup at Blocks = 2: the request ready against an independent count of
# owed responses, response order by numbered ids under free back-pressure, response
# hold, and the presentation cycle of one freely chosen lookup. Full proof by
# k-induction.
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I. vy_track_pkg.sv vy_ram_1r1w.sv vy_track_lookup.sv vy_track_lookup_harness.sv --top vy_track_lookup_harness
prep -top vy_track_lookup_harness

[files]
../../../rtl/track/vy_track_pkg.sv
../../../rtl/common/vy_assert.svh
../../../rtl/common/vy_ram_1r1w.sv
../../../rtl/track/vy_track_lookup.sv
vy_track_lookup_harness.sv
