# 425 MHz, times in picoseconds
set clk_period 2353
set clk_port [get_ports clk_i]
create_clock -name clk -period $clk_period $clk_port

# A unit laid out at other parameters goes by its nickname (vy_rotate_write)
set design vy_nbldpc
foreach var {DESIGN_NAME DESIGN_NICKNAME VY_TOP} {
  if {[info exists ::env($var)]} {
    set design $::env($var)
  }
}
set whole_block [expr {$design in {vy_nbldpc vy_track}}]

# A unit's ports are driven and captured by flops on the design's clock tree, so they
# are timed against a virtual clock that arrives with that tree rather than with the
# port. The CTS reports put the tree 204 to 359 ps after the port at WC, and the
# routed timing of the same trees 100 to 160 ps after it at BC. One source latency has
# to serve both corners, so it sits between them. The latency is a source latency,
# because the flow drops any other kind on a virtual clock once the tree is built.
set tree_latency 155
if {!$whole_block} {
  # Synthesis timing has no tree, so there the port clock is ideal as well
  create_clock -name clk_ports -period $clk_period
  if {![info exists ::env(VY_DATA_ONLY)]} {
    set_clock_latency -source $tree_latency [get_clocks clk_ports]
  }
}

# Ports of the unit by name, a bus whole or one bit of it (event_i[3]). A name that
# matches no port is an error, so that a renamed port cannot drop its budget.
proc vy_ports {ports names} {
  set found {}
  foreach name $names {
    set matched 0
    foreach port $ports {
      set full [get_full_name $port]
      if {$full eq $name || [regsub {\[\d+\]$} $full ""] eq $name} {
        lappend found $port
        set matched 1
      }
    }
    if {!$matched} {
      error "constraint.sdc: no port $name in $::design"
    }
  }
  return $found
}

# Budgets in percent of the period. The maximum is the share a port leaves to the
# other side of the net. The minimum defaults to 0, and for an output it is the
# receiver's minimum, which the output has to hold for.
proc vy_in {share names {min 0} {clock clk_ports}} {
  set ports [vy_ports [all_inputs -no_clocks] $names]
  set_input_delay -max [expr {$share * $::clk_period / 100.0}] -clock $clock $ports
  set_input_delay -min [expr {$min * $::clk_period / 100.0}] -clock $clock $ports
}

proc vy_out {share names {min 0} {clock clk_ports}} {
  set ports [vy_ports [all_outputs] $names]
  set_output_delay -max [expr {$share * $::clk_period / 100.0}] -clock $clock $ports
  set_output_delay -min [expr {-$min * $::clk_period / 100.0}] -clock $clock $ports
}

# Board ports
set board_inputs {
  s_axis_tvalid_i s_axis_tdata_i s_axis_tlast_i s_axis_tuser_i m_axis_tready_i
  rd_req_ready_i rd_rsp_valid_i rd_rsp_i
  s_axil_awvalid_i s_axil_awaddr_i s_axil_wvalid_i s_axil_wdata_i s_axil_wstrb_i
  s_axil_bready_i s_axil_arvalid_i s_axil_araddr_i s_axil_rready_i
}
set board_outputs {
  s_axis_tready_o m_axis_tvalid_o m_axis_tdata_o m_axis_tlast_o m_axis_tuser_o
  rd_req_valid_o rd_req_o rd_rsp_ready_o
  s_axil_awready_o s_axil_wready_o s_axil_bvalid_o s_axil_bresp_o s_axil_arready_o
  s_axil_rvalid_o s_axil_rdata_o s_axil_rresp_o irq_o
}

if {$whole_block} {
  # The board takes 30 % of the period on each side and holds its inputs for 5 %
  set_input_delay -max [expr {0.3 * $clk_period}] -clock clk [all_inputs -no_clocks]
  set_input_delay -min [expr {0.05 * $clk_period}] -clock clk [all_inputs -no_clocks]
  set_output_delay -max [expr {0.3 * $clk_period}] -clock clk [all_outputs]
  set_output_delay -min 0 -clock clk [all_outputs]
} else {
  # A net between two units splits the period, so that the driver's output delay is
  # the period less the receiver's input delay. Off the feed-through chains below
  # the split is even. The minimum is 0 on both sides, so a driver holds its outputs
  # until the edge of clk_ports and a receiver accepts a change from that edge on.
  # Outputs on the BC tree leave a unit at about that edge, and holding them any later
  # would take a chain of hold buffers on every output bit. The budgets leave nothing
  # for the wire between two units at the top. make synth times the paths between
  # units only before placement, on ideal clocks, so these budgets are what the
  # layouts of the units are checked against.
  set_input_delay -max [expr {0.5 * $clk_period}] -clock clk_ports [all_inputs -no_clocks]
  set_input_delay -min 0 -clock clk_ports [all_inputs -no_clocks]
  set_output_delay -max [expr {0.5 * $clk_period}] -clock clk_ports [all_outputs]
  set_output_delay -min 0 -clock clk_ports [all_outputs]

  # Unit ports that are ports of the whole block meet the board as the block does,
  # against the clock port. The virtual clock would move the board's edge by the tree
  # latency, and outputs of a unit with a shorter tree of its own then miss hold.
  set unit_ports {}
  foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
    lappend unit_ports [regsub {\[\d+\]$} [get_full_name $port] ""]
  }
  set inputs {}
  foreach name $board_inputs {
    if {$name in $unit_ports} {
      lappend inputs $name
    }
  }
  set outputs {}
  foreach name $board_outputs {
    if {$name in $unit_ports} {
      lappend outputs $name
    }
  }
  if {$inputs ne {}} {
    vy_in 30 $inputs 5 clk
  }
  if {$outputs ne {}} {
    vy_out 30 $outputs 0 clk
  }

  # The release of reset is synchronous to clk_i at the block's port and is timed at
  # every flop. The reset distribution between the block's port and the units is a
  # tree balanced with the clock's, so it reaches a unit with clk_ports and up to 20 %
  # of the period later. With the board's 30 % that leaves rst_ni 50 %, and the
  # board's 5 % is its minimum. vy_mem_bank, which holds only memories, has no reset.
  if {[llength [get_ports -quiet rst_ni]] > 0} {
    vy_in 50 rst_ni 5
  }

  # Feed-through chains. A combinational path from an input to an output of one unit
  # joins the nets on either side into one path of one cycle, and the period is split
  # along the longest such chain, about equally between the units on it. An input
  # takes the share of the units ahead of it and an output the share of those after
  # it, and the two sides of every net add up to the period. A budget covers a whole
  # bus, so bits of it on shorter chains get less than their equal share.
  # make budget-check traces the chains from the RTL and fails on a net that does not
  # add up.
  switch -- $design {
    vy_regs {
      # Abort request, first of six units to vy_cnp_lane_pipe
      vy_out 83 {abort_valid_o abort_tag_o abort_all_o}
      # Configuration and profile valid, first of three units up to s_axis_tready_o
      vy_out 75 {cfg_o prof_valid_o}
      # Busy from vy_sched, which passes on abort_mark_i
      vy_in 67 busy_i
      # Release of a job, through vy_synd_out and vy_rrc
      vy_in 75 {job_release_i job_release_prof_i}
      # Response and timeout events of vy_rrc, five units behind the abort request
      vy_in 80 {event_i[3] event_i[4] event_i[6]}
    }
    vy_rrc {
      # Abort request from vy_regs, one unit down the abort chain
      vy_in 17 {abort_valid_i abort_tag_i abort_all_i}
      vy_in 25 cfg_i
      # Tags launched by vy_sched and vy_synd_out straight from flops
      vy_in 33 {dec_start_tag_i pkt_done_tag_i}
      # End decision and release of a waiting page, after vy_synd_out and vy_sched
      vy_in 60 {dec_end_i dec_end_valid_i wait_release_i wait_release_tag_i}
      vy_in 67 {in_busy_i in_stall_i}
      # Aborted tags, two units down the abort chain with four to go
      vy_out 67 abort_now_o
      # Job state into vy_ingest_strobe, which passes it on to s_axis_tready_o
      vy_out 75 {abort_mark_o job_abort_o job_expect_o job_live_o job_step_o}
      # Release of a job at the end of the m_axis_tready_i chain
      vy_out 25 {job_release_o job_release_prof_o}
      # Events and timeouts, last but one on the abort chain
      vy_out 20 {event_o timeout_o timeout_tag_o}
    }
    vy_sched {
      # Abort marks, configuration and the free output buffer start chains here
      vy_in 25 {abort_mark_i cfg_i obuf_free_i}
      vy_in 33 abort_now_i
      vy_in 67 rdy_valid_i
      # Launched from flops into a feed-through of the next unit
      vy_out 67 {dec_start_tag_o gamma_c2v_o gamma_ch_o ret_o}
      vy_out 33 busy_o
      # End decision, retire valid and page waits pass through one more unit
      vy_out 40 {dec_end_o dec_end_valid_o ret_valid_o wait_release_o wait_release_tag_o}
      vy_out 25 {iss_valid_o page_release_o page_release_page_o}
    }
    vy_ingest_strobe {
      # Configuration and job state, second of three units up to s_axis_tready_o
      vy_in 25 {cfg_i prof_valid_i job_abort_i job_expect_i job_live_i job_step_i}
      vy_in 75 {page_release_i page_release_page_i}
      vy_in 80 {timeout_i timeout_tag_i}
      vy_out 33 {in_busy_o in_stall_o rdy_valid_o}
    }
    vy_ingest_llr {
      vy_in 25 cfg_i
    }
    vy_synd_out {
      # End decision from vy_sched, passed on to the buffer read of vy_synd_dec
      vy_in 60 {dec_end_i dec_end_valid_i}
      vy_in 80 corrected_i
      vy_out 20 {buf_col_o buf_re_o}
      vy_out 67 pkt_done_tag_o
      # Free output buffer, first of three units to vy_rrc
      vy_out 75 obuf_free_o
    }
    vy_synd_dec {
      vy_in 33 rd_edge_i
      vy_in 60 {end_dpar_i end_emit_i end_valid_i}
      vy_in 67 {rd_valid_i upd_valid_i}
      # Buffer read of vy_synd_out, at the end of the end-decision chain
      vy_in 80 {buf_col_i buf_re_i}
      vy_out 20 corrected_o
    }
    vy_synd_prod {
      vy_in 33 ret_i
      vy_in 60 ret_valid_i
      vy_in 67 upd_valid_i
    }
    vy_mem_pipe {
      vy_in 33 ret_i
      vy_in 60 ret_valid_i
      vy_in 67 upd_valid_i
      vy_in 75 iss_valid_i
      # Read edge into vy_vnp_seq, which passes it on to the lanes
      vy_out 67 rd_edge_o
      vy_out 33 rd_valid_o
      # Write enables of the banks and rotator, behind the squash of vy_sched
      vy_out 20 {c2v_we_o post_we_o}
      vy_out 17 rotate_write_en_o
    }
    vy_mem_bank {
      vy_in 80 {c2v_we_i post_we_i}
    }
    vy_rotate_write {
      # Write enable, last of six units behind the abort request
      vy_in 83 en_i
    }
    vy_vnp_seq {
      vy_in 33 {gamma_c2v_i gamma_ch_i rd_edge_i ret_i}
      vy_in 60 ret_valid_i
      vy_in 67 rd_valid_i
      vy_out 67 v2c_edge_o
      # Lane controls passed through from vy_sched and vy_mem_pipe
      vy_out 33 {gamma_c2v_o gamma_ch_o rd_no_c2v_o rd_slot_o rd_use_ch_o ret_slot_o}
      vy_out 33 upd_valid_o
      # Only the squash passes through to v2c_valid_o, so the split leaves most of the
      # cycle to the coefficient lookup behind it in vy_cnp_seq
      vy_out 40 v2c_valid_o
      vy_out 20 {ret_valid_o squash_o}
      vy_out 17 rd_valid_o
    }
    vy_vnp_lane {
      vy_in 67 {gamma_c2v_i gamma_ch_i rd_no_c2v_i rd_slot_i rd_use_ch_i ret_slot_i}
      vy_in 80 {ret_valid_i squash_i}
      vy_in 83 rd_valid_i
    }
    vy_cnp_seq {
      vy_in 33 {ret_i v2c_edge_i}
      vy_in 60 ret_valid_i
      vy_in 60 v2c_valid_i
      # Controls of the ECN loops, passed on by vy_cnp_lane_pipe to the ECNs
      vy_out 67 {bwd_first_o bwd_valid_o fwd_from_v2c_o fwd_valid_o}
      vy_out 33 {in_coef_o v2c_waddr_next_o}
      vy_out 20 {c2v_valid_o fwd_we_next_o}
      # Entry and buffer controls, fifth of six units behind the abort request
      vy_out 17 {buf_re_next_o fwd_raddr_next_o in_valid_o v2c_raddr_next_o v2c_we_next_o}
    }
    vy_cnp_lane_pipe {
      # ECN results and loop controls pass through to the next ECN
      vy_in 33 {bwd_first_i bwd_result_i bwd_valid_i fwd_from_v2c_i fwd_result_i fwd_valid_i
                merge_result_i}
      vy_out 33 {bwd_ecn_a_o bwd_ecn_b_o bwd_ecn_valid_o fwd_ecn_a_o fwd_ecn_b_o
                 fwd_ecn_valid_o merge_ecn_a_o merge_ecn_b_o merge_ecn_valid_o}
      vy_in 67 {in_coef_i v2c_waddr_next_i}
      vy_in 80 fwd_we_next_i
      vy_in 83 {buf_re_next_i fwd_raddr_next_i in_valid_i v2c_raddr_next_i v2c_we_next_i}
    }
    vy_ecn {
      # Operands from vy_cnp_lane_pipe, whose loop paths pass through it
      vy_in 67 {a_i b_i valid_i}
      vy_out 67 c_o
    }
  }
}

# Before placement the reset net is one unbuffered net to every flop, so make synth
# cuts it and times neither the release of reset nor the paths from rst_ni to the
# ready outputs. Only the layouts time them, with the budget above.
if {[info exists ::env(VY_DATA_ONLY)]} {
  set_false_path -from [get_ports rst_ni]
}
