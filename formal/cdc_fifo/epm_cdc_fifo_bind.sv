// ============================================================================
// epm_cdc_fifo_bind.sv  Attach the shadow-store properties to every FIFO
// ============================================================================

bind epm_cdc_fifo epm_cdc_fifo_props #(
    .WIDTH     (WIDTH),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_props (
    .i_wr_clk  (i_wr_clk),
    .i_wr_rst_n(i_wr_rst_n),
    .i_push_ok (push_ok),
    .i_wr_clear(wr_clear),
    .i_wr_slot (wr_bin_r[DEPTH_LOG2-1:0]),
    .i_wr_data (i_wr_data),
    .i_wr_ready(o_wr_ready),
    .i_wr_full (o_wr_full),
    .i_rd_clk  (i_rd_clk),
    .i_rd_rst_n(i_rd_rst_n),
    .i_pop_ok  (pop_ok),
    .i_rd_slot (rd_bin_r[DEPTH_LOG2-1:0]),
    .i_rd_data (o_rd_data),
    .i_rd_ready(o_rd_ready),
    .i_rd_empty(o_rd_empty)
);
