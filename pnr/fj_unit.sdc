# Layout constraints of one unit, ASAP7 units (ps)

set clock_period 1739
set clock_uncertainty 50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty $clock_uncertainty [get_clocks clk]

# Port budgets
#
# A path between units runs from a register of one, through its output logic and the
# other's input logic, to a register of the other, and must fit in one cycle less the
# uncertainty (1,689 ps). We give each side half of that, 845 ps of maximum delay on every
# input and output, so the two sides of a boundary add up to one cycle whatever drives the
# port, registered or not. For hold, the minimum delays of the two sides add up to the
# uncertainty (25 ps each), so the launch side's guaranteed delay and the capture side's
# add up to the uncertainty and the capturing register's hold time.
#
# The ports are timed on a virtual clock that takes the arrival of this unit's own tree as
# its latency, at each corner in its own mode (pnr/corner_modes.tcl). The budgets therefore
# assume that the top matches the insertion delay of every unit's tree at both corners, so
# that the registers of two neighbours see the same edge within the uncertainty.
set port_max_delay 845
set port_min_delay 25

create_clock -name clk_port -period $clock_period
set_clock_uncertainty $clock_uncertainty [get_clocks clk_port]
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_port -max $port_max_delay $data_inputs
set_input_delay -clock clk_port -min $port_min_delay $data_inputs
set_output_delay -clock clk_port -max $port_max_delay [all_outputs]
set_output_delay -clock clk_port -min $port_min_delay [all_outputs]

# Reset
#
# The block takes rst_n from a register outside it with 520 ps of input delay (the block's
# own SDC), and we allow 80 ps more for the wire to the unit. Several units gate a ready or
# a valid with the reset, and such an output gets what is left of its 844 ps.
set reset_max_delay 600
set_input_delay -clock clk_port -max $reset_max_delay [get_ports rst_n]

# Ports budgeted from what drives them
#
# A port that follows another port through logic has no room under the half split. Where
# the input of such a path is driven straight from a register of a neighbour, we give the
# input less delay, the clock to output and the wire, and the unit keeps the rest:
#   fj_cbuild tile_in_data: the output skid register of fj_dwt, ahead of tile_in_ready
#   fj_dwt_level desc, desc_valid: the level's descriptor queue in fj_dwt, and in_data: the
#     input beat skid of fj_dwt at level 1, or the read port of the upper level's LL FIFO,
#     with 400 ps for the FIFO's read multiplexer, so ll_data, the same port seen from the
#     upper level, leaves 400 ps as well
#   fj_rate_hull hist_mode: a decode of the frame state register of fj_rate, ahead of
#     walk_done, with more for its wire to the eight engines
# fj_dwt and fj_rate are laid out only in parts, so their sides of these ports are timed by
# the synthesis of the whole design.
#
# fj_dwt_level's in_ready and desc_ready follow desc and the reset through the column stage,
# so they get 944 ps and their takers 745 ps: the pop of fj_dwt's descriptor queue, the
# beat router of fj_dwt at level 1, and ll_ready, the pop of the LL FIFO, seen from the
# upper level.
#
# fj_mq_coder takes wr_req_ready from the round robin of fj_mq's write arbiter, which grants
# on the registered requests of the six coders. The request leaves a register, so it gets
# 300 ps on the coder side, the arbiter 445 ps, and the coder's input logic the rest.
#
# fj_t2's read request leaves through its fetch arbiter, whose grant is gated with the
# reset, so the reset's 600 ps and about 260 ps of grant and select logic come before the
# port. The request gets 645 ps and fj_t2 keeps 1,044 ps. fj_mem takes it through one
# multiplexer into its request skid register and gets the 1,044 ps of input delay.
set unit_budgets {
  fj_cbuild_flat {
    input {tile_in_data} 300
  }
  fj_dwt_level_flat {
    input {desc desc_valid} 300
    input {in_data} 400
    output {ll_data} 1289
    output {in_ready desc_ready} 745
    input {ll_ready} 944
  }
  fj_rate_hull_flat {
    input {hist_mode} 400
  }
  fj_mq_coder_flat {
    output {wr_req_valid} 1389
    input {wr_req_ready} 745
  }
  fj_t2_flat {
    output {mem_rd_ar_valid mem_rd_ar_addr mem_rd_ar_len mem_rd_ar_tag} 645
  }
}

# fj_mem's request ports are packed over its read clients, client 0 in the low bits, and a
# budget here applies to the slice of one client: client, number of clients, delay.
# fj_t2 is read client 3 of 4.
set client_budgets {
  fj_mem_flat {
    input {rd_ar_valid rd_ar_addr rd_ar_len rd_ar_tag} 3 4 1044
  }
}
# The unit is known by DESIGN_NAME, which the layout flow and the synthesis step set
set unit_name [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : ""}]
if {[dict exists $unit_budgets $unit_name]} {
  foreach {direction names delay} [dict get $unit_budgets $unit_name] {
    set ports {}
    foreach name $names {
      lappend ports {*}[get_ports -quiet [list $name "$name\[*\]"]]
    }
    if {[llength $ports] == 0} {
      error "fj_unit.sdc: no port $names in $unit_name"
    }
    if {$direction eq "input"} {
      set_input_delay -clock clk_port -max $delay $ports
    } else {
      set_output_delay -clock clk_port -max $delay $ports
    }
  }
}
if {[dict exists $client_budgets $unit_name]} {
  foreach {direction names client clients delay} [dict get $client_budgets $unit_name] {
    set ports {}
    foreach name $names {
      set bits [llength [get_ports -quiet "$name\[*\]"]]
      if {$bits == 0 || $bits % $clients != 0} {
        error "fj_unit.sdc: $name of $unit_name has $bits bits for $clients clients"
      }
      set width [expr {$bits / $clients}]
      for {set bit [expr {$client * $width}]} {$bit < ($client + 1) * $width} {incr bit} {
        lappend ports {*}[get_ports "$name\[$bit\]"]
      }
    }
    if {$direction eq "input"} {
      set_input_delay -clock clk_port -max $delay $ports
    } else {
      set_output_delay -clock clk_port -max $delay $ports
    }
  }
}

# The reset net has no buffers until the resizer builds its tree during placement, so it
# stays untimed until then; pnr/time_reset.tcl lifts this exception.
set_false_path -from [get_ports rst_n]
