// Checker bind for aly_mmse_step

bind aly_mmse_step aly_mmse_step_checker #(
    .STEP_LATENCY  (aly_mmse_pkg::STEP_LATENCY),
    .GROUP_INTERVAL(aly_mmse_pkg::GROUP_INTERVAL),
    .LAST_PHASE    (LAST_PHASE),
    .NUM_LAYERS    (NUM_LAYERS),
    .STEP          (STEP),
    .SCALE_MULTS   (SCALE_MULTS),
    .SCALE_SLOTS   (SCALE_SLOTS),
    .SOURCE_DEPTH  (SOURCE_DEPTH),
    .LANE_DEPTH    (LANE_DEPTH),
    .FIRST_SLOT    (FIRST_SLOT),
    .LAST_SLOT     (LAST_SLOT)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (start),
    .done        (done),
    .phase       (phase),
    .layers_in   (layers_in),
    .layers_out  (layers_out),
    .pivot_start (pivot_start),
    .rsqrt_valid (rsqrt_valid),
    .source_load (source_load),
    .source_shift(source_shift),
    .product_load(product_load),
    .lane_load   (lane_load),
    .row_load    (row_load),
    .inverse_load(inverse_load),
    .carry_load  (carry_load),
    .out_load    (out_load)
);
