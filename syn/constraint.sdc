current_design $::env(DESIGN_NAME)

set clk_period 2222
create_clock -name clk -period $clk_period [get_ports i_clk]

# From the clock tree on, syn/after_place.tcl names a register of this design in io_reference and
# reads these constraints again. Port delays then count from the clock at that register, because
# the flops of the neighbours hang on the same tree.
set ref {}
if {[info exists ::io_reference]} {
  set ref [list -reference_pin $::io_reference]
}

# port drive and load
set data_inputs [all_inputs -no_clocks]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

if {$::env(DESIGN_NAME) eq "fw_ddg"} {
  # every port is timed against the one clock. The minimum input delay is the clock-to-output time
  # of a neighbouring flop at the fast corner, and the minimum output delay of -20 ps is the hold
  # time of a neighbouring flop reached with no logic in between.

  # list-mode stream, registered at both ends by the coincidence processor and the downstream stage
  # beside the block. o_s_axis_tready is driven by flops, by i_rst_n and by i_m_axis_tready through
  # the full register slices, so i_m_axis_tready to o_s_axis_tready is the only stream path that
  # crosses the block without a flop.
  set stream_in [get_ports {i_s_axis_* i_m_axis_tready}]
  set stream_out [get_ports {o_m_axis_* o_s_axis_tready}]
  set_input_delay -max 600 -clock clk {*}$ref $stream_in
  set_input_delay -min 20 -clock clk {*}$ref $stream_in
  set_output_delay -max 600 -clock clk {*}$ref $stream_out
  set_output_delay -min -20 -clock clk {*}$ref $stream_out

  # register and host memory buses cross the chip interconnect, so they keep less of the period
  set bus_in [get_ports {i_s_axil_* i_m_axi_*}]
  set bus_out [get_ports {o_s_axil_* o_m_axi_*}]
  set_input_delay -max 800 -clock clk {*}$ref $bus_in
  set_input_delay -min 20 -clock clk {*}$ref $bus_in
  set_output_delay -max 800 -clock clk {*}$ref $bus_out
  set_output_delay -min -20 -clock clk {*}$ref $bus_out

  # reset comes from a synchronizer flop and leaves most of the period for the reset buffer tree
  set_input_delay -max 400 -clock clk {*}$ref [get_ports i_rst_n]
  set_input_delay -min 20 -clock clk {*}$ref [get_ports i_rst_n]

  # the interrupt is synchronized by its receiver, so only a short wire budget is given
  set_output_delay -max 400 -clock clk {*}$ref [get_ports o_irq]
  set_output_delay -min -20 -clock clk {*}$ref [get_ports o_irq]
} else {
  # A unit or piece laid out alone. Where the neighbour registers its side of a port, that flop
  # and the wire get 200 ps (clock to output plus wire at the slow corner, or setup plus wire), and
  # the minimum delays are those of the full block. Ports that the neighbour drives or reads
  # through its own logic get the share of the period that this logic leaves, in the sections
  # below, so a path split between two units adds up to the period.
  set_input_delay -max 200 -clock clk {*}$ref $data_inputs
  set_input_delay -min 20 -clock clk {*}$ref $data_inputs
  set_output_delay -max 200 -clock clk {*}$ref [all_outputs]
  set_output_delay -min -20 -clock clk {*}$ref [all_outputs]

  # ports of the block keep the block's own figures, the reset among them
  set_input_delay -max 400 -clock clk {*}$ref [get_ports i_rst_n]
  set top_stream_in [get_ports -quiet {i_s_tdata* i_s_tkeep* i_s_tlast i_s_tvalid i_m_tready}]
  set top_stream_out [get_ports -quiet {o_m_tdata* o_m_tkeep* o_m_tlast o_m_tvalid o_s_tready}]
  if {[llength $top_stream_in] > 0} {
    set_input_delay -max 600 -clock clk {*}$ref $top_stream_in
  }
  if {[llength $top_stream_out] > 0} {
    set_output_delay -max 600 -clock clk {*}$ref $top_stream_out
  }

  # fw_csr merges the frame taken flags of every owner into its seen flags (205 ps in its own
  # netlist)
  set frame_taken [get_ports -quiet o_frame_taken]
  if {[llength $frame_taken] > 0} {
    set_output_delay -max 250 -clock clk {*}$ref $frame_taken
  }

  switch $::env(DESIGN_NAME) {
    fw_tag {
      # fw_ingress passes o_beat_ready through the ready of its input slice and an AND with its
      # hold flags to o_s_axis_tready (131 ps in its own netlist with four AND inputs; the fifth,
      # the frame limit flag, comes from a flop), where the block's 600 ps output delay applies
      set_output_delay -max 750 -clock clk {*}$ref [get_ports o_beat_ready]

      # fw_gate ripples o_marker_ready back through the frees of its four stages to
      # o_frame_ready (341 ps in its own netlist), and fw_pred decodes that into its frame state
      set_output_delay -max 900 -clock clk {*}$ref [get_ports o_marker_ready]

      # fw_csr_counters decode the gate and add the counts into 32-bit counters (580 ps in the
      # netlist of fw_csr)
      set_output_delay -max 650 -clock clk {*}$ref [get_ports {o_gate_stats[*] o_marker_sent}]
    }
    fw_ingress {
      # i_beat_ready is the block's m_axis tready (600 ps) through fw_tag (208 ps in its own
      # netlist)
      set_input_delay -max 850 -clock clk {*}$ref [get_ports i_beat_ready]

      # fw_tag takes o_beat_valid into its output slice through the marker select (243 ps in its
      # own netlist)
      set_output_delay -max 300 -clock clk {*}$ref [get_ports o_beat_valid]

      # fw_geom decodes o_geom_valid and the lanes into the read enables of its table macros
      # (258 ps in its own netlist, with the 50 ps setup of the register file)
      set_output_delay -max 300 -clock clk {*}$ref [get_ports {o_geom_valid o_geom_lanes[*]}]

      # fw_csr_counters add the statistics into 32-bit counters (558 ps in the netlist of fw_csr)
      set_output_delay -max 600 -clock clk {*}$ref [get_ports {o_stats[*]}]
    }
    fw_gate {
      # i_marker_ready is the block's m_axis tready (600 ps) through fw_tag (167 ps in its own
      # netlist)
      set_input_delay -max 800 -clock clk {*}$ref [get_ports i_marker_ready]

      # fw_tag turns o_marker_valid into o_beat_ready (115 ps in its own netlist), which
      # fw_ingress passes to o_s_axis_tready (131 ps), where the block's 600 ps output delay
      # applies
      set_output_delay -max 850 -clock clk {*}$ref [get_ports o_marker_valid]

      # fw_csr_counters add the reject flag into a 32-bit counter (512 ps in the netlist of fw_csr)
      set_output_delay -max 550 -clock clk {*}$ref [get_ports o_reject]

      # fw_pred gates its prediction registers by the abort flag of the frame (353 ps in its own
      # netlist, 418 ps in its routed layout)
      set_input_delay -max 450 -clock clk {*}$ref [get_ports {i_pred[*]}]
    }
    fw_trace {
      # the write master keeps the block's m_axi figures
      set_input_delay -max 800 -clock clk {*}$ref [get_ports {i_awready i_wready i_bresp[*] i_bvalid}]
      set_output_delay -max 800 -clock clk {*}$ref [get_ports {o_aw* o_w* o_bready}]

      # i_result_valid is the block's m_axis tready (600 ps) through fw_tag (167 ps) and the
      # AND with the marker valid in fw_gate (47 ps, in their own netlists)
      set_input_delay -max 850 -clock clk {*}$ref [get_ports i_result_valid]

      # fw_div decodes the result valid from its last stage (217 ps in its own netlist), gates
      # the result fields by the abort and below flags (259 ps) and reads the side from the head
      # of its side FIFO (421 ps)
      set_input_delay -max 250 -clock clk {*}$ref [get_ports i_cod_valid]
      set_input_delay -max 300 -clock clk {*}$ref [get_ports {i_cod_res[*]}]
      set_input_delay -max 450 -clock clk {*}$ref [get_ports {i_cod_side[*]}]

      # fw_csr_counters add the overflow and drop flags into 32-bit counters (533 ps in the
      # netlist of fw_csr), and its read mux takes the head pointer (367 ps)
      set_output_delay -max 600 -clock clk {*}$ref [get_ports {o_trace_overflow o_trace_drop*}]
      set_output_delay -max 400 -clock clk {*}$ref [get_ports {o_trace_head[*] o_trace_error}]
    }
    fw_csr {
      # the register slave and the interrupt keep the block's figures
      set_input_delay -max 800 -clock clk {*}$ref [get_ports {i_aw* i_w* i_bready i_ar* i_rready}]
      set_output_delay -max 800 -clock clk {*}$ref [get_ports {o_awready o_wready o_b* o_arready o_rdata* o_rresp* o_rvalid}]
      set_output_delay -max 400 -clock clk {*}$ref [get_ports o_irq]

      # the enable and pending flag feed the lane parse of fw_ingress (588 ps in its own netlist)
      # and the window and zone compares of the other frame owners
      set_output_delay -max 650 -clock clk {*}$ref [get_ports {o_enable o_frame_pending}]

      # The frame group also sets the TOF width multiply of fw_geom (1,243 ps in its own netlist),
      # which is longer than any other use of it. This unit drives the group from its flops
      # (138 ps in its own netlist), so the 200 ps input default of the other units covers it and
      # the rest of the period goes to the multiply.
      set_output_delay -max 1300 -clock clk {*}$ref [get_ports {o_frame_cfg[*]}]

      # fw_trace compares the ring size and tail with its head pointer (666 ps in its own
      # netlist)
      set_output_delay -max 700 -clock clk {*}$ref [get_ports {o_trace_*}]

      # fw_cond writes the coefficient banks through their row decode (612 ps in its own
      # netlist, with the 50 ps setup of the register file)
      set_output_delay -max 700 -clock clk {*}$ref [get_ports {o_coef_wr_*}]

      # the model window read data is the OR and mux of the registered answers of fw_qrarr and
      # fw_pred in fw_ddg
      set_input_delay -max 250 -clock clk {*}$ref [get_ports {i_model_rd_done i_model_rd_data[*]}]

      # fw_div ANDs the low-zone flag from its result register (291 ps in its own netlist)
      set_input_delay -max 300 -clock clk {*}$ref [get_ports i_low_zone]

      # the host take only clears the push flag (72 ps in the total-body netlist of this unit, 116 ps
      # in its routed layout), so this unit keeps 300 ps and fw_qrarr the rest for its feeder
      set_input_delay -max 1922 -clock clk {*}$ref [get_ports i_host_push_taken]
    }
    fw_div {
      # fw_codacc turns o_cod_ready into its drain issue, which pops its queue and steps the
      # zone and read pointers
      set_output_delay -max 600 -clock clk {*}$ref [get_ports o_cod_ready]

      # fw_pred_solve ORs o_solve_ready into o_pair_ready and loads its request register, and
      # fw_qrarr pops its pair FIFO and counts the pair in its scheduler with it
      set_output_delay -max 650 -clock clk {*}$ref [get_ports o_solve_ready]

      # fw_cond adds a valid result to its credit count as it pushes it into its result FIFO
      # (360 ps in its own netlist), and fw_trace decodes it into the enables of its record
      # registers (677 ps in its routed layout)
      set_output_delay -max 750 -clock clk {*}$ref [get_ports o_cod_res_valid]

      # fw_pred_solve writes a solve result into its theta store and return FIFO
      set_output_delay -max 400 -clock clk {*}$ref [get_ports o_solve_res_valid]

      # fw_csr_counters add the low-zone flag into a 32-bit counter (495 ps in the netlist of
      # fw_csr)
      set_output_delay -max 550 -clock clk {*}$ref [get_ports o_low_zone]

      # fw_pred_solve returns a credit as it pops its result FIFO (407 ps in its own netlist,
      # 507 ps in its routed layout)
      set_input_delay -max 550 -clock clk {*}$ref [get_ports i_solve_res_credit]
    }
    fw_codacc {
      # i_req_ready is o_cod_ready of fw_div, decoded from its solve request and divider state
      # (381 ps in its own netlist)
      set_input_delay -max 600 -clock clk {*}$ref [get_ports i_req_ready]

      # fw_div takes the request through its zone and side decode into its accept register (424 ps
      # in its own netlist), and passes the valid on to o_solve_ready (240 ps), which fw_qrarr and
      # fw_pred_solve read with a 650 ps budget
      set_output_delay -max 450 -clock clk {*}$ref [get_ports {o_req[*]}]
      set_output_delay -max 900 -clock clk {*}$ref [get_ports o_req_valid]
    }
    fw_geom {
      # fw_ingress clears the valid of its output register while a closing item waits for a bank
      # credit, a zero test of its credit count (318 ps in its own netlist)
      set_input_delay -max 350 -clock clk {*}$ref [get_ports i_valid]

      # fw_codacc negates the positions of a delayed lane into its decode registers (546 ps in its
      # own netlist at 4 zones, whose decode is that of 16) and decodes the valid and the lane
      # kinds into its close, zero and abort flags (221 ps)
      set_output_delay -max 600 -clock clk {*}$ref [get_ports {o_lanes[*]}]
      set_output_delay -max 250 -clock clk {*}$ref [get_ports o_valid]
    }
    fw_cond {
      # fw_div decodes the result valid from its last stage (217 ps in its own netlist) and gates
      # the result fields and the held transaxial y quotient by the abort and below flags (259 and
      # 277 ps)
      set_input_delay -max 250 -clock clk {*}$ref [get_ports i_res_valid]
      set_input_delay -max 300 -clock clk {*}$ref [get_ports {i_res[*] i_side[*]}]

      # fw_div adds the credit into its result credit count (218 ps in its own netlist)
      set_output_delay -max 250 -clock clk {*}$ref [get_ports o_res_credit]

      # fw_pred compares the epoch of a frame sample to take the frame group into its active copy
      # (315 ps in its own netlist)
      set_output_delay -max 350 -clock clk {*}$ref [get_ports {o_frame_valid o_frame[*]}]

      # The zone samples go into the register slice in fw_ddg, whose ready follows o_zone_ready
      # of fw_qrarr while it holds a second word. fw_qrarr decodes that ready from its own flops
      # through the feeder's frame compare and context state (1,279 ps in its clinical netlist,
      # because the total-body array is too large to synthesize alone), and the slice adds an OR.
      set_input_delay -max 1350 -clock clk {*}$ref [get_ports i_zone_ready]
    }
    fw_pred {
      # fw_cond pushes its zone FIFO from the frame register free (467 ps in its own netlist)
      set_output_delay -max 500 -clock clk {*}$ref [get_ports o_frame_ready]

      # i_frame_ready is the block's m_axis tready (600 ps) through fw_tag (167 ps) and the frees
      # of fw_gate (341 ps). It is held to the 522 ps that the 900 ps budget of fw_tag on
      # o_marker_ready leaves behind fw_gate, and o_frame gets that share on top of the epoch
      # compare of fw_gate into its frees (235 ps). fw_gate takes o_frame_valid into its active
      # group (306 ps).
      set_input_delay -max 1700 -clock clk {*}$ref [get_ports i_frame_ready]
      set_output_delay -max 800 -clock clk {*}$ref [get_ports {o_frame[*]}]
      set_output_delay -max 350 -clock clk {*}$ref [get_ports o_frame_valid]

      # fw_div passes the solve valid on to o_cod_ready (181 ps in its own netlist), which
      # fw_codacc reads with a 600 ps budget, and decodes o_solve_ready from its divider state
      # (467 ps)
      set_output_delay -max 850 -clock clk {*}$ref [get_ports o_div_valid]
      set_input_delay -max 500 -clock clk {*}$ref [get_ports i_div_ready]

      # fw_qrarr selects the pair FIFO head and compares its count (383 and 220 ps in its
      # total-body netlist) and takes the pop into its scheduler credit (219 ps). This unit takes
      # the pair into its divider request (1,177 ps in its total-body netlist) and the valid into
      # its request register (223 ps), and passes i_div_ready on to o_pair_ready (152 ps, 320 ps in
      # its routed layout), so it keeps 1,622, 1,772 and 1,000 ps on these ports.
      set_input_delay -max 600 -clock clk {*}$ref [get_ports {i_pair[*]}]
      set_input_delay -max 450 -clock clk {*}$ref [get_ports i_pair_valid]
      set_output_delay -max 1222 -clock clk {*}$ref [get_ports o_pair_ready]

      # o_half_busy leaves half_busy_r, and fw_qrarr gates the slot flags of its operand fetch
      # with it into the pick register of fw_qr_taps, so that unit keeps all of the period but the
      # 200 ps of this flop and its wire
      set_output_delay -max 2022 -clock clk {*}$ref [get_ports {o_half_busy[*]}]

      # This unit keeps 422 ps behind i_theta_ready for the pop of its return FIFO (294 ps in its
      # total-body netlist, 363 ps in its routed layout). The context and kept flag of o_theta
      # are read from the FIFO head (608 ps in the same netlist) and o_theta_valid leaves
      # ret_loaded_r (110 ps), so this unit keeps 1,022 and 300 ps for them. In the rest fw_qrarr
      # selects the wait flag by the returned context into o_theta_ready and takes the theta into
      # its scheduler.
      set_input_delay -max 1800 -clock clk {*}$ref [get_ports i_theta_ready]
      set_output_delay -max 1200 -clock clk {*}$ref [get_ports {o_theta[*]}]
      set_output_delay -max 1922 -clock clk {*}$ref [get_ports o_theta_valid]

      # fw_csr_counters add the pivot flag into a 32-bit counter (549 ps in the netlist of fw_csr),
      # and fw_csr_host sets the pivot flag of the context (216 ps)
      set_output_delay -max 600 -clock clk {*}$ref [get_ports o_pivot_valid]
      set_output_delay -max 250 -clock clk {*}$ref [get_ports {o_pivot_ctx[*]}]

      # the model window read of fw_csr is decoded from its read target (260 ps in its own
      # netlist), and its answer passes the OR and mux of fw_ddg into the read data register of
      # fw_csr (380 ps for the done flag, 274 ps for the data, in its own netlist)
      set_input_delay -max 300 -clock clk {*}$ref [get_ports i_host_rd_valid]
      set_output_delay -max 450 -clock clk {*}$ref [get_ports o_host_rd_valid]
      set_output_delay -max 350 -clock clk {*}$ref [get_ports {o_host_rd_data[*]}]
    }
    fw_qr_sched {
      # the retiring operation leaves a CORDIC output register through the OR and 2:1 mux of
      # fw_qr_ctx
      set_input_delay -max 300 -clock clk {*}$ref [get_ports {i_ret_valid i_ret_ctx[*]}]

      # a pair pop is o_pair_ready of fw_pred (1,000 ps) through the AND with the pair valid in
      # fw_qrarr
      set_input_delay -max 1050 -clock clk {*}$ref [get_ports i_pair_pop]

      # a theta take selects the wait flag of the returned context (16:1) in fw_qrarr, behind the
      # 1,022 ps of fw_pred (1,480 ps in the total-body netlist of fw_qrarr, less the share of this
      # unit in its own netlist at 16 contexts)
      set_input_delay -max 1600 -clock clk {*}$ref [get_ports {i_theta_take i_theta_ctx[*]}]

      # starts and the issue hold come from the row and reset sequencing of fw_qrarr, which
      # decodes the context state outputs below
      set_input_delay -max 400 -clock clk {*}$ref [get_ports {i_start_* i_hold}]
      set_output_delay -max 500 -clock clk {*}$ref [get_ports {o_wait_theta[*] o_busy[*] o_solving[*] \
        o_count[*] o_quiet o_reset_*}]
    }
    fw_qr_cordic - fw_qr_cordic_vec - fw_qr_cordic_rot {
      # i_value is read from a register-file bank of fw_qr_ctx (218 ps clock to output), through
      # the bank row select, the hold register mux, the bank and source muxes and the zero gate
      set_input_delay -max 450 -clock clk {*}$ref [get_ports {i_value[*]}]

      # the rotation pipelines record each direction decision through a slot compare into the
      # enable of their record flops, and the decisions leave stage registers through one AND, so
      # the inputs keep the 200 ps default
      set_output_delay -max 300 -clock clk {*}$ref [get_ports {o_dir_write[*] o_dir_slot[*] o_dir_up[*]}]

      # results go to the row buffer of 16 x 9 words through the write-enable decode and the
      # three-way write mux, and to the bank write ports behind the row decode of the macro wrapper
      set_output_delay -max 400 -clock clk {*}$ref [get_ports {o_value[*] o_x[*]}]
      set_output_delay -max 600 -clock clk {*}$ref [get_ports {o_valid o_meta[*]}]

      # the retiring context selects the scheduler state of that context (16:1), increments its
      # sample count, compares it with the block length and writes the next state
      set_output_delay -max 1000 -clock clk {*}$ref [get_ports {o_retire_valid o_retire_meta[*]}]
    }
    fw_qr_ctx {
      # fw_qr_sched issues the vectoring operation behind its hold input (771 ps with the 400 ps
      # budget of i_hold, in its own netlist at 16 contexts) and marks the last rotation by a
      # compare of its pair count (582 ps)
      set_input_delay -max 800 -clock clk {*}$ref [get_ports {i_vec_op[*]}]
      set_input_delay -max 600 -clock clk {*}$ref [get_ports {i_rot_a_op[*] i_rot_b_op[*]}]

      # fw_qr_sched takes the retiring operation into the count and next state of its context
      # (361 ps for the valid, 855 ps for the context, in its own netlist at 16 contexts)
      set_output_delay -max 400 -clock clk {*}$ref [get_ports o_ret_valid]
      set_output_delay -max 900 -clock clk {*}$ref [get_ports {o_ret_ctx[*]}]

      # Read from the RTL of fw_qrarr. The order of each context is a 2:1 select of the two
      # configuration registers and a clamp, and a model window read decodes the element number of
      # its address into the row and column of the bank through a chain of compares.
      set_input_delay -max 300 -clock clk {*}$ref [get_ports {i_ctx_order[*] i_rd_go}]
      set_input_delay -max 500 -clock clk {*}$ref [get_ports {i_rd_addr[*] i_rd_pipe[*]}]

      # fw_qrarr pushes a solve pair into its pair FIFO through the count compare and selects the
      # read data of the model window by pipeline and half word into its answer register
      set_output_delay -max 250 -clock clk {*}$ref [get_ports {o_pair_push o_pair[*] o_rd_data[*]}]
    }
    fw_qr_taps {
      # The figures of fw_qrarr come from its total-body netlist, less the share of this unit in
      # its own netlist at 16 contexts. The feeder of fw_qrarr starts a row from the busy flags
      # and marks of this unit (1,585 ps for the sample, 1,771 ps for the taps of the started
      # context, selected by its context), and a full reset or full theta take clears the history
      # (1,597 ps, from the zone sample through the feeder or the theta context of fw_pred). The
      # fetch hold compares that context with the fetch context (1,371 ps), the open flags and
      # halves of the frame slots come from the slot ring and the busy halves (812 ps), and the
      # configuration of the pick is selected by o_fetch_ctx (620 ps).
      set_input_delay -max 1600 -clock clk {*}$ref [get_ports {i_start i_ctx[*] i_slot[*] i_y[*] \
        i_u[*]}]
      set_input_delay -max 1800 -clock clk {*}$ref [get_ports {i_order[*] i_taps[*]}]
      set_input_delay -max 1650 -clock clk {*}$ref [get_ports {i_clear i_clear_ctx[*]}]
      set_input_delay -max 1450 -clock clk {*}$ref [get_ports i_fetch_hold]
      set_input_delay -max 850 -clock clk {*}$ref [get_ports {i_fetch_open[*] i_slot_half[*]}]
      set_input_delay -max 650 -clock clk {*}$ref [get_ports {i_fetch_order[*] i_fetch_taps[*]}]

      # The feeder of fw_qrarr decodes the busy context and the marks into its start and its
      # o_theta_ready, whose 422 ps budget in fw_pred it meets with 250 and 554 ps to spare (1,690
      # and 1,552 ps after the port). The fetching flags take 1,449 ps, the last row 1,626 ps and
      # the idle flag, through the host take, 1,188 ps. The slots of the row, the marks and the
      # fetch, and the fetch busy flag, go into the hand-over of the head slot (854, 877, 685 and
      # 477 ps), o_fetch_ctx selects the configuration of the pick and compares with the theta
      # return (584 ps), and the row goes into the row buffer of fw_qr_ctx (478 ps for the
      # valid, 449 ps for the index, 290 ps for the value).
      set_output_delay -max 1700 -clock clk {*}$ref [get_ports {o_busy_ctx[*] o_row_ctx[*]}]
      set_output_delay -max 1550 -clock clk {*}$ref [get_ports {o_marked[*]}]
      set_output_delay -max 1450 -clock clk {*}$ref [get_ports {o_fetching[*]}]
      set_output_delay -max 1650 -clock clk {*}$ref [get_ports o_row_done]
      set_output_delay -max 1200 -clock clk {*}$ref [get_ports o_idle]
      set_output_delay -max 850 -clock clk {*}$ref [get_ports {o_busy_slot[*]}]
      set_output_delay -max 900 -clock clk {*}$ref [get_ports {o_mark_slot[*]}]
      set_output_delay -max 700 -clock clk {*}$ref [get_ports {o_fetch_slot[*]}]
      set_output_delay -max 500 -clock clk {*}$ref [get_ports o_fetch_busy]
      set_output_delay -max 600 -clock clk {*}$ref [get_ports {o_fetch_ctx[*]}]
      set_output_delay -max 500 -clock clk {*}$ref [get_ports o_row_valid]
      set_output_delay -max 450 -clock clk {*}$ref [get_ports {o_row_index[*]}]
      set_output_delay -max 300 -clock clk {*}$ref [get_ports {o_row_value[*]}]
    }
    fw_qrarr {
      # The budgets of the neighbours on these ports give this unit 1,300 ps for the zone ready
      # (1,350 ps in fw_cond, less the OR of the slice in fw_ddg), 1,922 ps for the host take in
      # fw_csr, and in fw_pred 600 ps for the pair and 450 ps for its valid, and 1,222 ps behind
      # the pop. The busy halves come from a flop of fw_pred and keep the 200 ps default.
      set_output_delay -max 922 -clock clk {*}$ref [get_ports o_zone_ready]
      set_output_delay -max 300 -clock clk {*}$ref [get_ports o_host_taken]
      set_output_delay -max 1622 -clock clk {*}$ref [get_ports {o_pair[*]}]
      set_output_delay -max 1772 -clock clk {*}$ref [get_ports o_pair_valid]
      set_input_delay -max 1000 -clock clk {*}$ref [get_ports i_pair_ready]

      # the theta return of fw_pred arrives after 1,022 ps, its valid after 300 ps, and fw_pred
      # keeps 422 ps behind o_theta_ready
      set_input_delay -max 1022 -clock clk {*}$ref [get_ports {i_theta[*]}]
      set_input_delay -max 300 -clock clk {*}$ref [get_ports i_theta_valid]
      set_output_delay -max 422 -clock clk {*}$ref [get_ports o_theta_ready]

      # the model window answer passes the OR and mux of fw_ddg into the read data register of
      # fw_csr (380 ps for the done flag, 274 ps for the data, in its own netlist)
      set_output_delay -max 450 -clock clk {*}$ref [get_ports o_model_rd_valid]
      set_output_delay -max 350 -clock clk {*}$ref [get_ports {o_model_rd_data[*]}]
    }
  }
}

# The reset net is unbuffered until placement, so its paths are cut here and timed again from
# the clock tree step on (syn/after_place.tcl, PRE_CTS_TCL in config.mk).
set_false_path -from [get_ports i_rst_n]
