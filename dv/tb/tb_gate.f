+incdir+.
../../rtl/pkg/vy_pkg.sv
vy_tb_pkg.sv
vy_flow_pkg.sv
vy_scoreboard.sv
vy_latency.sv
vy_axil_master.sv
vy_chan_bfm.sv
vy_axis_sink.sv
tb_top.sv
