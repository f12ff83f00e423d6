# Kennet-FMI port budgets: one clock at 480 MHz, in the PDK's picoseconds
set clock_period 2083

# Shares of the period at a boundary between two units. The driving unit may
# spend output_share after its last register, the wire takes wire_share, and
# the receiving unit may spend input_share before its first register. The
# three add up to the period.
set output_share 0.40
set wire_share 0.10
set input_share 0.50
set input_max [expr {($output_share + $wire_share) * $clock_period}]
set output_max [expr {($wire_share + $input_share) * $clock_period}]

# Every output holds until hold_time after the edge, and every input counts
# on that less the clock skew between two units
set hold_time 40
set skew_allowance 25
set input_min [expr {$hold_time - $skew_allowance}]
set output_min [expr {-$hold_time}]

create_clock -name clk -period $clock_period [get_ports clk]
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

# Port delays count from the clock at the unit's own registers, as the
# engine's one balanced tree gives every unit the same arrival. Synthesis
# has no tree, so a virtual clock of the same period stands for that edge.
# The layout sets port_reference to a register clock pin and times the ports
# from the clock's arrival there, which follows the tree at each corner.
if {[info exists port_reference]} {
  set port_clock [list -clock clk -reference_pin $port_reference]
} else {
  create_clock -name clk_ports -period $clock_period
  set port_clock [list -clock clk_ports]
}
set_input_delay {*}$port_clock -max $input_max $data_inputs
set_input_delay {*}$port_clock -min $input_min $data_inputs
set_output_delay {*}$port_clock -max $output_max [all_outputs]
set_output_delay {*}$port_clock -min $output_min [all_outputs]

# The synchronous reset has no buffer tree before layout, so synthesis does
# not time it. The layout builds the tree and times it like any input.
if {![info exists port_reference]} {
  set_false_path -from [get_ports rst_n]
}

# Paths from an input straight to an output cross two boundaries in one
# cycle, so they do not fit the shares above. Each gets the two port delays
# and a share of its own: 20% for a gate or two, 35% for a table read or the
# reset's fan-out. The units at its far ends must leave that share and the
# second wire out of their own time at these ports.
if {![info exists design]} {
  set design [get_property [current_design] name]
}
set through_short [expr {$input_max + 0.20 * $clock_period + $output_max}]
set through_long [expr {$input_max + 0.35 * $clock_period + $output_max}]
proc through {limit from_ports to_ports} {
  set_max_delay $limit -from [get_ports $from_ports] -to [get_ports $to_ports]
}

switch -- $design {
  kn_err {
    # an abort request stops the ring's fetch in the cycle it is raised
    through $through_short ring_abort_req ring_stop
  }
  kn_dma {
    # VALID and READY are held low while rst_n is low
    through $through_long rst_n {m_axi_host_arvalid m_axi_host_awvalid m_axi_host_wvalid
      m_axi_host_bready m_axi_host_rready}
    # the read grant hands AR acceptance back to the requester
    through $through_short {m_axi_host_arready s_rd_valid} s_rd_ready
  }
  kn_host {
    # VALID and READY are held low while rst_n is low
    through $through_long rst_n {s_axil_awready s_axil_wready s_axil_arready s_axil_bvalid
      s_axil_rvalid}
  }
  kn_mport {
    # VALID and READY are held low while rst_n is low
    through $through_long rst_n {m_axi_arvalid m_axi_rready m_rsp_valid s_req_ready}
    # the round-robin grant answers the requests of the same cycle
    through $through_short s_req_valid s_req_ready
  }
  kn_loc_contig {
    # VALID and READY are held low while rst_n is low
    through $through_long rst_n {m_pos_valid s_walk_ready}
  }
  kn_ctx {
    # a returned 12-mer goes to the list bank of its context's parity
    through $through_short s_kret_ctx s_kret_ready
  }
  kn_cluster_req {
    # the side path's request takes the cache's place in that cycle
    through $through_short s_cache_valid s_cache_ready
  }
  kn_loc_walk_sample {
    # the round-robin grant answers the requests of the same cycle
    through $through_short s_req_valid s_req_ready
  }
  kn_ocache_bank {
    # a lookup enters only with a place reserved in its port's queue
    through $through_short rsv_room {rsv_valid s_lk_ready}
  }
  kn_occ_step {
    # each position is compared with the PRIMARY register
    through $through_long primary {table_primary0 table_primary1}
  }
  kn_rdec {
    # a length beat needs room for its burst as well
    through $through_short s_rdata_last s_rdata_ready
  }
  kn_rdec_check {
    # a descriptor fault is reported once the epoch setup is taken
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
