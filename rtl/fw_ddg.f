pkg/fw_pkg.sv
pkg/fw_reg_pkg.sv
pkg/fw_csr_pkg.sv
pkg/fw_trace_pkg.sv
common/fw_ram_1r1w.sv
common/fw_ram_1rw.sv
common/fw_fifo.sv
common/fw_reg_slice.sv
common/fw_booth_csa.sv
fw_csr_axil.sv
fw_csr_decode.sv
fw_csr_counters.sv
fw_csr_host.sv
fw_csr.sv
fw_ingress.sv
fw_geom_mul.sv
fw_geom_rsqrt_seed.sv
fw_geom_rsqrt.sv
fw_geom_shift.sv
fw_geom_table.sv
fw_geom.sv
fw_codacc.sv
fw_div.sv
fw_cond_coef.sv
fw_cond_biquad.sv
fw_cond_weight.sv
fw_cond_zone.sv
fw_cond_polarity.sv
fw_cond.sv
fw_qr_scale.sv
fw_qr_comp.sv
fw_qr_cordic.sv
fw_qr_sched.sv
fw_qr_taps.sv
fw_qr_ctx.sv
fw_qrarr.sv
fw_pred_solve.sv
fw_pred_rate.sv
fw_pred_step.sv
fw_pred.sv
fw_gate_hist.sv
fw_gate.sv
fw_tag.sv
fw_trace_rec.sv
fw_trace_axi.sv
fw_trace.sv
fw_ddg.sv
