// Checker binds for the common wrappers

bind aly_fifo aly_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_checker (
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

bind aly_fifo_ram aly_fifo_checker #(
    .WIDTH        (WIDTH),
    .DEPTH        (DEPTH),
    .HEAD_REGISTER(1'b1)
) u_checker (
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

bind aly_skid aly_skid_checker #(
    .WIDTH(WIDTH)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_open      (in_open),
    .in_valid     (in_valid),
    .in_ready     (in_ready),
    .in_data      (in_data),
    .out_valid    (out_valid),
    .out_ready    (out_ready),
    .out_data     (out_data),
    .head_valid_q (head_valid_q),
    .spare_valid_q(spare_valid_q)
);

bind aly_stream_fork aly_stream_fork_checker #(
    .WIDTH(WIDTH)
) u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_ready   (in_ready),
    .in_data    (in_data),
    .in_b_only  (in_b_only),
    .out_a_valid(out_a_valid),
    .out_a_ready(out_a_ready),
    .out_b_valid(out_b_valid),
    .out_b_ready(out_b_ready)
);

bind aly_ram_1p aly_ram_checker #(
    .DEPTH(DEPTH)
) u_checker (
    .clk   (clk),
    .access(enable),
    .addr  (addr)
);

bind aly_ram_1r1w aly_ram_checker #(
    .DEPTH(DEPTH)
) u_write_checker (
    .clk   (clk),
    .access(write_enable),
    .addr  (write_addr)
);

bind aly_ram_1r1w aly_ram_checker #(
    .DEPTH(DEPTH)
) u_read_checker (
    .clk   (clk),
    .access(read_enable),
    .addr  (read_addr)
);

bind aly_mix_lead aly_mix_lead_checker #(
    .WIDTH(WIDTH)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_valid      (job_valid),
    .job_ctx        (job_ctx),
    .job_b          (job_b),
    .job_last_symbol(job_last_symbol),
    .release_valid  (release_valid),
    .release_ctx    (release_ctx),
    .in_a_valid     (in_a_valid),
    .in_a_ready     (in_a_ready),
    .in_a_data      (in_a_data),
    .in_a_hdr       (in_a_hdr),
    .in_b_valid     (in_b_valid),
    .in_b_ready     (in_b_ready),
    .in_b_data      (in_b_data),
    .in_b_hdr       (in_b_hdr),
    .out_valid      (out_valid),
    .out_ready      (out_ready),
    .out_data       (out_data),
    .entry_valid    (entry_valid),
    .entry_ready    (entry_ready),
    .entry          (entry),
    .follow_idle    (follow_idle),
    .decide         (decide),
    .pick_b         (pick_b),
    .active_q       (active_q),
    .segment_q      (segment_q),
    .last_b_q       (last_b_q),
    .clean_q        (clean_q),
    .pending_q      (pending_q),
    .blocker_q      (blocker_q)
);

bind aly_mix_follow aly_mix_follow_checker #(
    .WIDTH       (WIDTH),
    .EARLY_MARKER(EARLY_MARKER)
) u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_a_valid(in_a_valid),
    .in_a_ready(in_a_ready),
    .in_a_data (in_a_data),
    .in_b_valid(in_b_valid),
    .in_b_ready(in_b_ready),
    .in_b_data (in_b_data),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .head_valid(head_valid),
    .head      (head),
    .item      (item),
    .fire      (fire),
    .early_q   (early_q)
);
