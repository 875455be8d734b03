// Binds the transmission selector checker to its module, by module name.
bind vg_txsel_top vg_txsel_top_chk #(
    .NUM_CLASSES(NUM_CLASSES)
) u_vg_txsel_top_chk (
    .clk_core_i         (clk_core_i),
    .rst_core_ni        (rst_core_ni),
    .q_nonempty_i       (q_nonempty_i),
    .cfg_tx_en_i        (cfg_tx_en_i),
    .deq_e_valid_o      (deq_e_valid_o),
    .deq_e_ready_i      (deq_e_ready_i),
    .deq_e_class_o      (deq_e_class_o),
    .deq_p_valid_o      (deq_p_valid_o),
    .deq_p_ready_i      (deq_p_ready_i),
    .deq_p_class_o      (deq_p_class_o),
    .e_pick             (e_pick),
    .p_pick             (p_pick),
    .cand_e             (cand_e),
    .cand_p             (cand_p),
    .real_e             (real_e),
    .real_p             (real_p),
    .tx_en_s2_q         (tx_en_s2_q),
    .gates              (gates),
    .pause_i            (pause_i),
    .cfg_preempt_map_i  (cfg_preempt_map_i),
    .hold               (hold),
    .mm_preempt_active_i(mm_preempt_active_i),
    .sched_act_q        (u_sched.act_q),
    .hold_early         (u_sched.early_h_q | u_sched.early_r_q),
    .guard_on           (guard_on)
);

bind vg_txsel_wake vg_txsel_wake_chk u_vg_txsel_wake_chk (
    .clk_core_i  (clk_core_i),
    .rst_core_ni (rst_core_ni),
    .idle_i      (idle_i),
    .sched_idle_o(sched_idle_o),
    .wake_sec_o  (wake_sec_o),
    .wake_ns_o   (wake_ns_o)
);
