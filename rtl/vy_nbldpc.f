+incdir+common
pkg/vy_pkg.sv
pkg/vy_gf_pkg.sv
common/vy_ram_1p.sv
common/vy_ram_1r1w.sv
common/vy_sel6of16.sv
regs/vy_regs.sv
ingest/vy_ingest.sv
rrc/vy_rrc.sv
sched/vy_sched.sv
mem/vy_mem.sv
vnp/vy_vnp.sv
cnp/vy_cnp.sv
synd/vy_synd.sv
top/vy_nbldpc.sv
