# Paths from an input straight to an output
#
# These cross two boundaries in one cycle, so they do not fit the shares of
# the budget. Each gets the two port delays and a share of its own, 20 % for
# a gate or two and 35 % for a table read. The units at its far ends must
# leave that share and the second wire out of their own time at these
# ports.
#
# In layout the input delays count from the clock at a register of the unit,
# and that arrival is part of the path's start, while a maximum delay adds no
# clock at its end. The layout therefore passes the arrival in
# through_latency, once the tree is built.
if {![info exists design]} {
  set design [get_property [current_design] name]
}
if {![info exists through_latency]} {
  set through_latency 0
}
set through_short [expr {$input_max + 0.20 * $clock_period + $output_max + $through_latency}]
set through_long [expr {$input_max + 0.35 * $clock_period + $output_max + $through_latency}]
proc through {limit from_ports to_ports} {
  set_max_delay $limit -from [get_ports $from_ports] -to [get_ports $to_ports]
}

switch -- $design {
  kn_err {
    # an abort request stops the ring's fetch in the cycle it is raised
    through $through_short ring_abort_req ring_stop
  }
  kn_dma {
    # the read grant hands AR acceptance back to the requester
    through $through_short {m_axi_host_arready s_rd_valid} s_rd_ready
  }
  kn_mport {
    # the round-robin grant answers the requests of the same cycle
    through $through_short s_req_valid s_req_ready
  }
  kn_ctx {
    # a returned 12-mer goes to the list bank of its context's parity
    through $through_short s_kret_ctx s_kret_ready
  }
  kn_cluster_req {
    # a side read takes a bank's path when the bank has no read, and only
    # into a port queue place that this cycle's picks leave free
    through $through_short s_cache_valid s_cache_ready
    through $through_long rsv_count s_cache_ready
  }
  kn_loc_walk_sample {
    # the round-robin grant answers the requests of the same cycle
    through $through_short s_req_valid s_req_ready
  }
  kn_occ_step {
    # each position is compared with the PRIMARY register
    through $through_long primary {table_primary0 table_primary1}
  }
  kn_occ_pick {
    # the bank picks take list heads in the cycle they are offered
    through $through_long {port_open step_valid step_id step_two step_low_line step_high_line
      step_low_port step_high_port step_old lf_valid lf_walk lf_line m_lk_ready} \
      {step_take step_move step_move_to lf_take}
  }
  kn_rdec {
    # a length beat needs room for its burst as well
    through $through_short s_rdata_last s_rdata_ready
  }
  kn_rdec_check {
    # a faulty batch is reported once the epoch setup is taken
    through $through_short m_ep_ready fault_valid
  }
  kn_rdec_fetch {
    # read data beats pass to the sender unregistered
    through $through_short {s_rdata_valid s_rdata_data s_rdata_error s_rdata_last} \
      {m_beat_valid m_beat_data m_beat_error m_beat_last}
    through $through_short {m_beat_ready s_rdata_last} s_rdata_ready
  }
  kn_rdec_send {
    # the last beat of a read needs room for its metadata as well
    through $through_short s_beat_last s_beat_ready
  }
  kn_ret_epoch {
    # reads of the epoch table by the completion, placement and position units
    through $through_long {ack_data ack_epoch ack_error} {ack_first_error ack_ring
      count_epoch count_valid}
    through $through_long place_epoch place_ring
    through $through_long pos_epoch pos_ring
    # a dropped ring drops its epochs' writes at once
    through $through_long ring_drop epoch_drop
  }
  kn_ret_cpl {
    # write acknowledgements read the epoch's completion state
    through $through_long {ack_valid ack_epoch} {ack_completion ack_data}
    # allocation takes a ring's credit in the cycle it is offered
    through $through_long {live s_alloc_valid s_alloc_ring} {alloc_fire s_alloc_ready}
  }
  kn_ret_place {
    # locate work carries the ring of its epoch
    through $through_long epoch_ring m_loc_work
  }
  kn_ret_pos {
    # position records are refused before the epoch table is live
    through $through_short live s_pos_ready
  }
  kn_ret {
    # allocation takes a ring's credit in the cycle it is offered
    through $through_long s_alloc_ring s_alloc_ready
  }
}
