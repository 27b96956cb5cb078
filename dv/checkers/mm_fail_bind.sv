// Attaches the failure-handling checker to every mm_fail instance.
bind mm_fail mm_fail_chk #(
    .PROG_DEPTH (PROG_DEPTH),
    .ERASE_DEPTH(ERASE_DEPTH),
    .SUPERBLOCKS(SUPERBLOCKS)
) u_mm_fail_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .prog_in_q                (prog_in_q),
    .erase_in_q               (erase_in_q),
    .prog_count               (prog_count),
    .erase_count              (erase_count),
    .blk_fail_factory_valid   (blk_fail_factory_valid),
    .factory_in_ready         (factory_in_ready),
    .blk_fail_retired_valid   (blk_fail_retired_valid),
    .retired_in_ready         (retired_in_ready),
    .fail_blk_remap_valid     (fail_blk_remap_valid),
    .fail_blk_remap_ready     (fail_blk_remap_ready),
    .fail_blk_remap           (fail_blk_remap),
    .blk_fail_remap_done_valid(blk_fail_remap_done_valid),
    .waiting                  (state_q == FAIL_WAIT || state_q == FAIL_WRITE),
    .fail_ckpt_event_valid    (fail_ckpt_event_valid),
    .fail_ckpt_event_ready    (fail_ckpt_event_ready),
    .fail_ckpt_event          (fail_ckpt_event),
    .ckpt_fail_event_ack      (ckpt_fail_event_ack),
    .owed_valid               (owed_valid),
    .owed_in_ready            (owed_in_ready),
    .fail_blk_remap_write     (fail_blk_remap_write),
    .blk_fail_remap_entry_valid(blk_fail_remap_entry_valid),
    .fail_blk_retired_ack     (fail_blk_retired_ack)
);
