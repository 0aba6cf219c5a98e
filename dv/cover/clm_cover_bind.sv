// Cover points bound into the units

bind clm_fe clm_cover_fe u_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_active  (active_r),
    .i_start   (start),
    .i_shift   (shift_r),
    .i_hit     (hit_r),
    .i_hit_prev(hit_prev_r),
    .i_keep    (keep),
    .i_mask    (mask_r)
);

bind clm_coinc clm_cover_coinc u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_cfg       (i_cfg),
    .i_event     (o_event),
    .i_cnt_clr   (i_cnt_clr),
    .i_accept    (accept_any),
    .i_accept_sub(accept_sub),
    .i_latest    (latest_r),
    .i_bound     (bound_r)
);

bind clm_peak clm_cover_peak u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_cfg      (i_cfg),
    .i_zone_load(o_zone_load),
    .i_zones    (o_zones)
);

bind clm_peak_sel clm_cover_peak_sel u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_valid),
    .i_peak (i_peak.y != '0),
    .i_lead (new_lead),
    .i_far  (in_suffix)
);

bind clm_rng_stage_b clm_cover_lane u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_amb_step   (b_busy_r && (b_step_r == 4'd0) && !b_sum_r.inv),
    .i_grp_ok     (b_sum_r.grp_ok),
    .i_div_step   (b_busy_r && (b_step_r == 4'd3) && !b_sum_r.inv),
    .i_num_neg    (num_r[NUM_W-1]),
    .i_num_zero   (num_r == '0),
    .i_result_step(b_busy_r && !b_sum_r.inv && (b_step_r == 4'(B_RESULT))),
    .i_echo_found (b_sum_r.found && (den_r != '0)),
    .i_res_valid  (o_res_valid),
    .i_res        (o_res)
);

bind clm_seq clm_cover_seq u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_enable(i_enable),
    .i_apply(o_apply),
    .i_flash(flash),
    .i_credit_hold(slot_next && !in_line_r && i_enable && count_left && !i_upd_pending && !apply_r
        && (credit_r < line_credits)),
    .i_mode_wait(i_upd_pending && i_mode_change && !in_line_r && !credits_back),
    .i_settle_hold(timer_done && shot_wanted && (row_nxt == row_idx_r) && !row_ok),
    .i_rise(run_rise),
    .i_final_line(in_line_r && final_line_r),
    .i_final_wait(wait_r && wait_final_r && wait_end_r),
    .i_final_fire(shot_r.fire && fire_end_r && fire_final_r),
    .i_shot(o_shot)
);

bind clm_out clm_cover_out u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_tvalid(o_tvalid),
    .i_tready(i_tready),
    .i_tlast(o_tlast),
    .i_final_wait(written_all[rd_slot_r] && !final_all[rd_slot_r]
        && (32'(queue_cnt_r) + 32'(inflight_r) < QUEUE_DEPTH))
);

bind clm_out clm_cover_bloom u_cover_bloom (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cfg        (i_cfg),
    .i_res_valid  (i_res_valid),
    .i_res        (i_res),
    .i_final_valid(i_final_valid),
    .i_final      (i_final),
    .i_tvalid     (o_tvalid),
    .i_tready     (i_tready),
    .i_tuser      (o_tuser)
);

bind clm_regs clm_cover_regs u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_write     (write),
    .i_paddr     (i_paddr),
    .i_pwdata    (i_pwdata),
    .i_pstrb     (i_pstrb),
    .i_pslverr   (o_pslverr),
    .i_apply     (i_apply),
    .i_cfg       (o_cfg),
    .i_irq_event (i_irq_event),
    .i_dma_status(i_dma_status)
);

bind clm_dma clm_cover_dma u_cover (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_irq_event       (o_irq_event),
    .i_status          (o_status),
    .i_awvalid         (o_awvalid),
    .i_awready         (i_awready),
    .i_awaddr          (o_awaddr),
    .i_awlen           (o_awlen),
    .i_outstanding_full(32'(u_burst.issued_r) == clm_pkg::DMA_OUTSTANDING),
    .i_zero_mask_end   (empty)
);

bind clm_stat clm_cover_stat u_cover (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_line_written   (i_line_written),
    .i_period         (i_period),
    .i_lines          (lines_r),
    .i_period_done    (period_done),
    .i_restart        (i_restart),
    .i_alarm_noret    (o_alarm_noret),
    .i_alarm_sat      (o_alarm_sat),
    .i_alarm_clr_noret(i_alarm_clr_noret),
    .i_alarm_clr_sat  (i_alarm_clr_sat)
);

bind clm_spatial clm_cover_spatial u_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_cfg     (i_cfg),
    .i_usable  (i_usable),
    .i_gate    (i_gate),
    .i_flag    (o_flag),
    .i_flag_lo (i_flag_lo),
    .i_flag_hi (i_flag_hi),
    .i_gate_out(o_gate),
    .i_confirm (o_confirm)
);

bind clm_coinc clm_cover_confirm u_cover_confirm (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_cfg    (i_cfg),
    .i_gate   (i_gate),
    .i_confirm(i_confirm),
    .i_event  (o_event)
);
