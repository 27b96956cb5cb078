// Attaches the rebuild checks to every instance of the journal side and the token rule.
bind mm_rebuild_jread mm_rebuild_jread_chk #(
    .BEATS(BEATS)
) u_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .rebuild_dram_ar_valid(rebuild_dram_ar_valid),
    .rebuild_dram_ar_ready(rebuild_dram_ar_ready),
    .rebuild_dram_ar      (rebuild_dram_ar),
    .dram_rebuild_r_valid (dram_rebuild_r_valid),
    .free_q               (free_q),
    .stored_q             (stored_q),
    .beat_valid_q         (beat_valid_q),
    .checked_in_ready     (checked_in_ready),
    .run_start            (run_start),
    .run_idle             (run_idle),
    .slot_valid           (slot_valid),
    .slot_ready           (slot_ready),
    .slot_record          (slot_record),
    .slot_index           (slot_index),
    .pair_valid           (pair_valid),
    .pair_ready           (pair_ready),
    .pair_record          (pair_record),
    .pair_index           (pair_index),
    .journal_slots        (journal_slots)
);

bind mm_rebuild_journal mm_rebuild_journal_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .busy         (busy),
    .done         (done),
    .replay_valid (replay_valid),
    .replay_ready (replay_ready),
    .replay_event (replay_event),
    .scan_valid   (scan_valid),
    .scan_ready   (scan_ready),
    .scan_sb      (scan_sb),
    .slot_valid   (slot_valid),
    .slot_last    (slot_last),
    .pair_valid   (pair_valid),
    .pair_last    (pair_last),
    .run_pending_q(run_pending_q),
    .run_count_q  (run_count_q),
    .slots_q      (slots_q)
);

bind mm_rebuild_token mm_rebuild_token_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .judge_valid  (judge_valid),
    .judge_ready  (judge_ready),
    .verdict_valid(verdict_valid),
    .verdict_ready(verdict_ready),
    .verdict      (verdict)
);

bind mm_rebuild_apply mm_rebuild_apply_chk #(
    .TRACK(TRACK)
) u_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cleared              (cleared),
    .clearing_q           (clearing_q),
    .event_out_valid      (event_out_valid),
    .event_out_ready      (event_out_ready),
    .op_take              (op_take),
    .hazard               (hazard),
    .stage_kind           (stage_op_q.kind),
    .track_count_q        (track_count_q),
    .line_ready           (line_ready),
    .rebuild_dram_ar_valid(rebuild_dram_ar_valid),
    .rebuild_dram_ar_ready(rebuild_dram_ar_ready),
    .rebuild_dram_ar      (rebuild_dram_ar),
    .dram_rebuild_r_valid (dram_rebuild_r_valid),
    .rebuild_dram_aw_valid(rebuild_dram_aw_valid),
    .rebuild_dram_aw_ready(rebuild_dram_aw_ready),
    .rebuild_dram_aw      (rebuild_dram_aw),
    .rebuild_dram_w_valid (rebuild_dram_w_valid),
    .rebuild_dram_w_ready (rebuild_dram_w_ready),
    .rebuild_dram_w       (rebuild_dram_w),
    .dram_rebuild_b_valid (dram_rebuild_b_valid)
);

bind mm_rebuild mm_rebuild_chk u_chk (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .rebuild_busy                 (rebuild_busy),
    .rebuild_gtd_format           (rebuild_gtd_format),
    .rebuild_blk_format           (rebuild_blk_format),
    .formatted                    (formatted),
    .replay_root                  (replay_root),
    .image_named                  (image_named),
    .image_loaded                 (image_loaded),
    .image_start_q                (image_start_q),
    .image_busy                   (image_busy),
    .scan_start_q                 (scan_start_q),
    .scan_busy                    (scan_busy),
    .maps_start_q                 (maps_start_q),
    .maps_busy                    (maps_busy),
    .swap_start_q                 (swap_start_q),
    .swap_busy                    (swap_busy),
    .count_start_q                (count_start_q),
    .count_busy                   (count_busy),
    .sched_rebuild_read_done_valid(sched_rebuild_read_done_valid),
    .dram_rebuild_b_valid         (dram_rebuild_b_valid),
    .dram_rebuild_b               (dram_rebuild_b),
    .apply_event_valid            (apply_event_valid),
    .apply_event_ready            (apply_event_ready),
    .rebuild_dram_ar_valid        (rebuild_dram_ar_valid),
    .rebuild_dram_ar_ready        (rebuild_dram_ar_ready),
    .rebuild_dram_ar              (rebuild_dram_ar),
    .rebuild_sched_read_valid     (rebuild_sched_read_valid),
    .rebuild_sched_read_ready     (rebuild_sched_read_ready),
    .rebuild_sched_read           (rebuild_sched_read),
    .rebuild_xlt_req_valid        (rebuild_xlt_req_valid)
);
