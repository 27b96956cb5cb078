// Attaches the primitive checkers to every instance.
bind mm_fifo mm_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_mm_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind mm_skid mm_skid_chk #(
    .WIDTH(WIDTH)
) u_mm_skid_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_ready    (in_ready),
    .in_data     (in_data),
    .out_valid   (out_valid),
    .out_ready   (out_ready),
    .out_data    (out_data),
    .main_valid_q(main_valid_q),
    .skid_valid_q(skid_valid_q)
);

bind mm_rr_arb mm_rr_arb_chk #(
    .REQUESTERS(REQUESTERS)
) u_mm_rr_arb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (request),
    .accept     (accept),
    .grant_valid(grant_valid),
    .grant      (grant),
    .grant_index(grant_index)
);

bind mm_credit mm_credit_chk #(
    .CREDITS(CREDITS)
) u_mm_credit_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .credit_take  (credit_take),
    .credit_return(credit_return),
    .available    (available),
    .count        (count)
);

bind mm_prio_enc mm_prio_enc_chk #(
    .WIDTH(WIDTH)
) u_mm_prio_enc_chk (
    .request(request),
    .valid  (valid),
    .index  (index),
    .onehot (onehot)
);

bind mm_ram_1p mm_ram_1p_chk #(
    .DEPTH(DEPTH)
) u_mm_ram_1p_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .en   (en),
    .we   (we),
    .addr (addr)
);

bind mm_ram_1r1w mm_ram_1r1w_chk #(
    .DEPTH(DEPTH)
) u_mm_ram_1r1w_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);

bind mm_burst_fill mm_burst_fill_chk #(
    .MAX_BEATS(MAX_BEATS),
    .COUNT_W  (COUNT_W)
) u_mm_burst_fill_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .start_valid(start_valid),
    .start_ready(start_ready),
    .start_base (start_base),
    .start_beats(start_beats),
    .done_valid (done_valid),
    .done_ready (done_ready),
    .aw_valid   (aw_valid),
    .aw_ready   (aw_ready),
    .aw         (aw),
    .w_valid    (w_valid),
    .w_ready    (w_ready),
    .w_last     (w_last),
    .b_valid    (b_valid),
    .b_id       (b_id)
);

bind mm_mshr_queue mm_mshr_queue_chk #(
    .WIDTH(WIDTH)
) u_mm_mshr_queue_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
