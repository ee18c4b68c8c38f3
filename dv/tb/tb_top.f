+incdir+.
vy_tb_pkg.sv
vy_flow_pkg.sv
vy_scoreboard.sv
vy_latency.sv
vy_axil_master.sv
vy_chan_bfm.sv
vy_axis_sink.sv
vy_cover_ecn.sv
vy_cover.sv
../formal/synd/vy_synd_acc_check.sv
../formal/synd/vy_sched_ctrl_check.sv
tb_top.sv
