// ============================================================================
// epm_cover_ports_bind.sv  Attach the port reset points to both testbenches
// ============================================================================

bind tb_direct epm_cover_ports #(
    .PORTS(DIRECT_PORTS),
    .LANES(1)
) u_cover_ports (
    .i_core_clk    (core_clk),
    .i_core_rst_n  (ctl.core_rst_n),
    .i_apb_psel    (apb.psel),
    .i_clk         (host_clk),
    .i_rst_n       (ctl.host_rst_n),
    .i_port_ready  (port_ready),
    .i_req_valid   (req_valid),
    .i_req_msg     (req_msg),
    .i_credit_valid(req_credit_valid),
    .i_credit      (req_credit),
    .i_rsp_valid   (rsp_valid)
);

bind tb_switched epm_cover_ports #(
    .PORTS(1),
    .LANES(SWITCHED_LANES)
) u_cover_ports (
    .i_core_clk    (core_clk),
    .i_core_rst_n  (ctl.core_rst_n),
    .i_apb_psel    (apb.psel),
    .i_clk         (host_clk),
    .i_rst_n       (ctl.host_rst_n[0]),
    .i_port_ready  (port_ready),
    .i_req_valid   (req_valid),
    .i_req_msg     (req_msg),
    .i_credit_valid(req_credit_valid),
    .i_credit      (req_credit),
    .i_rsp_valid   (rsp_valid)
);
