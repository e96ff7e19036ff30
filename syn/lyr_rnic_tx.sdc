# =============================================================================
# lyr_rnic_tx.sdc : timing constraints, 575 MHz core clock
# =============================================================================

# clock, in the library's time unit (ps)
set clk_period      1739
set clk_uncertainty 50
create_clock -name clk -period $clk_period [get_ports clk]

# port clock
# Port delays count from a virtual clock of the same period. The neighbouring
# blocks are clocked by a tree like this one, so after the clock tree is built
# the layout gives this clock the tree's latency at each corner, and a port
# delay stays a share of the cycle between their registers and ours. Before
# that both clocks are ideal and time alike.
create_clock -name clk_port -period $clk_period

# gate clock
# A unit's active output is latched by the top's clock gate in front of the
# unit's clock tree, so it is timed against a virtual clock that keeps no tree
# latency when the layout aligns the port clock.
create_clock -name clk_gate -period $clk_period

set_clock_uncertainty $clk_uncertainty [all_clocks]

# The layout names the block in DESIGN_NAME. Synthesis of the whole design
# leaves it unset.
set block lyr_rnic_tx
if {[info exists ::env(DESIGN_NAME)]} {
  set block $::env(DESIGN_NAME)
}

set data_inputs [all_inputs -no_clocks]
set min_delay   20

# port loads and edges
# Every port meets about 50 um of wire to a neighbour (8.7 fF at the
# platform's 0.173 fF/um) and the 2x buffer that layout puts behind each port
# (0.5 fF). An input is driven by that buffer through the same wire, whose
# edge is 72 ps at the slow corner and 25 ps at the fast one. The edges are
# given as transitions, not as a driving cell, so that no line names the
# library of one corner.
set port_load          9.2
set input_edge_slow    72
set input_edge_fast    25
set_load $port_load [all_outputs]
set_input_transition -max $input_edge_slow $data_inputs
set_input_transition -min $input_edge_fast $data_inputs

# =============================================================================
# Whole design
# =============================================================================

# Inputs arrive up to 40 % into the cycle from the neighbouring block's flops,
# and outputs leave 40 % of the cycle for the receiver.
if {$block eq "lyr_rnic_tx"} {
  set_input_delay  -max [expr {$clk_period * 0.40}] -clock clk_port $data_inputs
  set_input_delay  -min $min_delay                  -clock clk_port $data_inputs
  set_output_delay -max [expr {$clk_period * 0.40}] -clock clk_port [all_outputs]
  set_output_delay -min $min_delay                  -clock clk_port [all_outputs]

  # The reset is asynchronous and released through the synchronizer, so its
  # input path is not timed against the clock.
  set_false_path -from [get_ports rst_n]

  # The unit clock gates are a latch and an AND gate. The latched enable must
  # be settled at the AND gate a clock edge's slope ahead of the clock.
  set_clock_gating_check -setup 20 -hold 20

  # The gating check is timed from the latch's opening edge, so what a late
  # enable borrows through the latch is capped. The cap leaves the latch's own
  # delay (65 ps at the slow corner), the gating check and the uncertainty of
  # the clock's high phase. The clock gates are the only latches.
  set_max_time_borrow 700 [get_clocks clk]
}

# =============================================================================
# Units
# =============================================================================

# A unit's port delays are its neighbour's share of the cycle. Each class
# gives the maximum output delay and the maximum input delay as shares of the
# period. The minimum delay of every port is 20 ps.
#
#   registered  driven by a flop, the driver's pin is reached by 25 %
#   logic       driven through logic, the driver's pin is reached by 50 %
#   chip        a port of the whole design, with its 40 % and 5 % of glue
#   late        QP context request words, reached by 65 %
#   forward     first half of a ready that returns in the same cycle
#   return      the ready that returns, reached by 70 %
#   early       a ready that the segmenter turns into a forward valid
#   gate        the unit's active output, into the top's clock gate, timed
#               against the gate clock
#
# An input counts the driver's time to its pin and 5 % of wire between the
# units. A later class overrides an earlier one, and a name may give a range
# of bits (req[522:523]).
#
#   class        output  input
set port_classes {
    registered   0.75    0.30
    logic        0.50    0.55
    chip         0.45    0.45
    late         0.35    0.70
    forward      0.65    0.40
    return       0.30    0.75
    early        0.80    0.25
    gate         0.20    -
}

# The classes of each unit's ports, from the drivers of the synthesized whole
# design. A port that is not listed is of class logic. The QP context store's
# ready depends on the valid and the op field (bits 523:522) of each request
# alone, so only these are forward, and the rest of each request word, which
# the store only registers, is late. In a unit, rst_n comes
# from the top's reset synchronizer, a flop, so it is timed as a registered
# input and the unit's reset tree keeps its recovery and removal checks.
set unit_ports {
  lyr_regs {
    chip       {psel penable pwrite paddr pwdata pstrb pprot prdata pready pslverr irq}
    registered {rst_n glb_cfg ring_cfg db_ready ring_cfg_ready hold_ack_valid hold_ack_qpn
                qpc_rsp_valid qpc_rsp cq_adv_valid cq_adv_cqn credit_free cq_stall ev_frame
                ev_frame_bytes ev_qpc_access stat_ev}
    late       {qpc_req}
    forward    {qpc_req[522:523] qpc_req_valid cq_sel}
    return     {qpc_req_ready cq_state}
    gate       {active}
  }
  lyr_sched {
    registered {rst_n cred_rsp cred_rsp_valid credit_free fetch_req fetch_req_valid
                regs_hold_ack_qpn regs_hold_ack_valid glb_cfg fetch_need_valid fetch_need_qpn
                fetch_req_ready work_upd_valid work_upd checkin_qpn block_qpn block_set
                block_read read_gate_valid read_gate_qpn credit_ret_valid credit_ret
                cred_req_valid cred_req rtx_blocked}
    forward    {grant grant_valid}
    return     {grant_ready}
    gate       {active}
  }
  lyr_wqe_prefetch {
    registered {rst_n db_ready fetch_need_qpn fetch_need_valid fetch_req_ready flush_ready
                flush_rec head_req_ready r_ready ring_cfg_ready work_upd work_upd_valid
                ring_cfg fetch_req_valid fetch_req r head_req_valid head_req wqe_ready rel
                rtx_blocked}
    forward    {ar ar_valid flush_rec_valid}
    return     {ar_ready flush_rec_ready}
    early      {release_ready}
    gate       {active}
  }
  lyr_qpc_store {
    registered {rst_n rsp rsp_valid ram_access}
    late       {req}
    forward    {req[522:523] req[1048:1049] req[1574:1575] req[2100:2101] req_valid}
    return     {req_ready}
    gate       {active}
  }
  lyr_segmenter {
    registered {rst_n checkin_qpn cred_req cred_req_valid head_req head_req_valid
                read_gate_qpn read_gate_valid rel wqe_ready cred_rsp cred_rsp_valid
                dma_cmd_ready hdr_ready head_req_ready qpc_co_rsp qpc_co_rsp_valid}
    late       {qpc_co qpc_ci}
    forward    {qpc_co[522:523] qpc_co_valid qpc_ci[522:523] qpc_ci_valid grant grant_valid}
    return     {grant_ready qpc_co_ready qpc_ci_ready}
    early      {release_ready}
    gate       {active}
  }
  lyr_payload_dma {
    registered {rst_n dma_cmd_ready pay pay_valid r_ready rd_err rd_err_valid pay_ready r
                rd_err_ready}
    forward    {ar ar_valid}
    return     {ar_ready}
    gate       {active}
  }
  lyr_hdr_builder {
    registered {rst_n desc_ready hb_valid glb_cfg hb_ready}
    gate       {active}
  }
  lyr_icrc_closer {
    chip       {tx_tdata tx_tkeep tx_tlast tx_tvalid tx_tready}
    registered {rst_n ev_frame ev_frame_bytes hb_ready pay_ready hb_valid pay_valid pay}
    gate       {active}
  }
  lyr_rtx {
    registered {rst_n block_qpn block_read block_set credit_ret credit_ret_valid hold
                hold_valid rd_err_ready stat_ev glb_cfg cq_stall rd_err_valid rd_err
                qpc_rsp_valid qpc_rsp flush_ready flush_rec cmpl_ready}
    late       {qpc_req}
    forward    {qpc_req[522:523] qpc_req_valid flush_rec_valid}
    return     {qpc_req_ready flush_rec_ready}
    gate       {active}
  }
  lyr_cmpl_writer {
    registered {rst_n aw aw_valid cmpl_ready cq_adv_cqn cq_adv_valid cq_stall w w_valid
                b_ready aw_ready w_ready b_valid b_resp}
    forward    {cq_sel}
    return     {cq_state}
    gate       {active}
  }
  lyr_rec_demux {
    chip       {rec_tdata rec_tvalid rec_tready}
    registered {rst_n}
    gate       {active}
  }
  lyr_axi_master {
    chip       {m_axi_*}
    registered {rst_n cw_aw_ready cw_b_valid cw_b_resp cw_w_ready dma_r wqe_r cw_aw
                cw_aw_valid cw_w cw_w_valid dma_r_ready wqe_r_ready cw_b_ready}
    forward    {dma_ar dma_ar_valid wqe_ar wqe_ar_valid}
    return     {dma_ar_ready wqe_ar_ready}
    gate       {active}
  }
}

# ports of a bus name or a pattern, or the bits of a range (name[low:high])
proc unit_port_list {ports pattern} {
  set low  0
  set high -1
  if {[regexp {^(.*)\[([0-9]+):([0-9]+)\]$} $pattern -> pattern low high]} {
    set high [expr {max($low, $high)}]
  }
  set found {}
  foreach port $ports {
    set bit -1
    set name [get_name $port]
    regexp {^(.*)\[([0-9]+)\]$} $name -> name bit
    if {![string match $pattern $name]} {
      continue
    }
    if {$high < 0 || ($bit >= $low && $bit <= $high)} {
      lappend found $port
    }
  }
  return $found
}

if {$block ne "lyr_rnic_tx"} {
  if {![dict exists $unit_ports $block]} {
    error "no port classes for $block"
  }

  # gate outputs apart
  set gate_outputs {}
  if {[dict exists $unit_ports $block gate]} {
    foreach pattern [dict get $unit_ports $block gate] {
      lappend gate_outputs {*}[unit_port_list [all_outputs] $pattern]
    }
  }
  set port_outputs {}
  foreach port [all_outputs] {
    if {[lsearch -exact $gate_outputs $port] < 0} {
      lappend port_outputs $port
    }
  }

  set_input_delay  -max [expr {$clk_period * 0.55}] -clock clk_port $data_inputs
  set_input_delay  -min $min_delay                  -clock clk_port $data_inputs
  set_output_delay -max [expr {$clk_period * 0.50}] -clock clk_port $port_outputs
  set_output_delay -min $min_delay                  -clock clk_port $port_outputs

  foreach {class output_share input_share} $port_classes {
    if {$class eq "gate" || ![dict exists $unit_ports $block $class]} {
      continue
    }
    foreach pattern [dict get $unit_ports $block $class] {
      set inputs  [unit_port_list $data_inputs $pattern]
      set outputs [unit_port_list $port_outputs $pattern]
      if {[llength $inputs]} {
        set_input_delay -max [expr {$clk_period * $input_share}] -clock clk_port $inputs
      }
      if {[llength $outputs]} {
        set_output_delay -max [expr {$clk_period * $output_share}] -clock clk_port $outputs
      }
    }
  }

  if {[llength $gate_outputs]} {
    set gate_share [lindex $port_classes [expr {[lsearch -exact $port_classes gate] + 1}]]
    set_output_delay -max [expr {$clk_period * $gate_share}] -clock clk_gate $gate_outputs
    set_output_delay -min $min_delay                         -clock clk_gate $gate_outputs
  }

  # segmenter feed-through
  # The segmenter's release_ready to qpc_ci_valid path is combinational. It
  # starts at a flop of the prefetch and ends at a flop of the QP context store,
  # and this unit's clock tree clocks neither, so the spread of its latency
  # (about 105 ps at WC) is no skew of that path. The path is timed without the
  # port clock's latency, from the input delay of its class to the output delay
  # of its class, within one period less the clock uncertainty for setup and
  # with the uncertainty as its minimum for hold, because a delay exception
  # leaves the uncertainty out.
  if {$block eq "lyr_segmenter"} {
    set through_from [get_ports release_ready]
    set through_to   [get_ports qpc_ci_valid]
    set_max_delay [expr {$clk_period - $clk_uncertainty}] -ignore_clock_latency \
        -from $through_from -to $through_to
    set_min_delay $clk_uncertainty -ignore_clock_latency -from $through_from -to $through_to
  }
}
