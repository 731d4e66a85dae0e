// ============================================================================
// epm_cover_ports.sv  Test-plan cover points of each port's resets
// ============================================================================

module epm_cover_ports
  import epm_pkg::*;
#(
    parameter int PORTS = 1,
    parameter int LANES = 1
) (
    input logic                             i_core_clk,
    input logic                             i_core_rst_n,
    input logic                             i_apb_psel,
    input logic         [PORTS-1:0]         i_clk,
    input logic         [PORTS-1:0]         i_rst_n,
    input logic         [PORTS-1:0]         i_port_ready,
    input logic         [PORTS*LANES-1:0]   i_req_valid,
    input epm_req_msg_t [PORTS*LANES-1:0]   i_req_msg,
    input logic         [PORTS*LANES-1:0]   i_credit_valid,
    input epm_credit_t  [PORTS*LANES-1:0]   i_credit,
    input logic         [PORTS*LANES-1:0]   i_rsp_valid
);

  localparam int KEYS = 2 * MAX_HOSTS;

  // ---- Per lane ----
  logic [PORTS*LANES-1:0] lane_busy;

  for (genvar lane = 0; lane < PORTS * LANES; lane++) begin : g_lane
    localparam int PORT = lane / LANES;

    logic            core_seen;
    logic            core_after_r = 1'b0;
    int              outstanding_r = 0;
    logic [KEYS-1:0] credit_seen_r = '0;
    logic [KEYS-1:0] credit_first_r = '0;
    logic [KEYS-1:0] credit_now;
    int              credit_key;
    int              req_key;

    // The core reset is sampled on the host clock, where it lasts at least
    // one edge.
    assign core_seen = !i_core_rst_n;

    // Requests in flight. A reset of either side abandons them.
    always_ff @(posedge i_clk[PORT]) begin
      if (!i_rst_n[PORT] || core_seen) outstanding_r <= 0;
      else outstanding_r <= outstanding_r + int'(i_req_valid[lane]) - int'(i_rsp_valid[lane]);
    end

    assign lane_busy[lane] = outstanding_r > 0;

    // First credit of each host and class since the port came up. The
    // direct build ignores the host field.
    always_comb begin
      credit_key = (LANES > 1) ? 2 * int'(i_credit[lane].host) + int'(i_credit[lane].cls) :
          int'(i_credit[lane].cls);
      req_key = (LANES > 1) ? 2 * int'(i_req_msg[lane].host) + int'(i_req_msg[lane].cls) :
          int'(i_req_msg[lane].cls);
      credit_now = '0;
      if (i_credit_valid[lane] && !credit_seen_r[credit_key]) credit_now[credit_key] = 1'b1;
    end

    always_ff @(posedge i_clk[PORT]) begin
      if (!i_rst_n[PORT] || !i_port_ready[PORT]) begin
        credit_seen_r  <= '0;
        credit_first_r <= '0;
      end else begin
        credit_seen_r  <= credit_seen_r | credit_now;
        credit_first_r <= credit_now;
      end
    end

    // Set by a core reset and cleared by a host reset alone, so that the
    // point counts only the first access after a core reset.
    always_ff @(posedge i_clk[PORT]) begin
      if (core_seen) core_after_r <= 1'b1;
      else if (!i_rst_n[PORT]) core_after_r <= 1'b0;
    end

    c_core_first_access :
    cover property (@(posedge i_clk[PORT])
      i_rst_n[PORT] && i_port_ready[PORT] && core_after_r && i_req_valid[lane] &&
      credit_first_r[req_key]);
  end

  // ---- Per port ----
  logic [PORTS-1:0] port_busy;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic busy_r = 1'b0;

    always_ff @(posedge i_clk[port]) busy_r <= lane_busy[port*LANES+:LANES] != '0;

    assign port_busy[port] = busy_r;
  end

  // ---- Host reset with requests in flight, per port ----
  // Coverage merges the instances of a generate loop, so every port's point
  // is written out.
  if (LANES == 1) begin : g_direct
    if (PORTS != 4) begin : g_ports
      $error("epm_cover_ports: the direct build's points name four ports");
    end

    c_port0_reset_inflight : cover property (@(posedge i_clk[0]) !i_rst_n[0] && port_busy[0]);
    c_port1_reset_inflight : cover property (@(posedge i_clk[1]) !i_rst_n[1] && port_busy[1]);
    c_port2_reset_inflight : cover property (@(posedge i_clk[2]) !i_rst_n[2] && port_busy[2]);
    c_port3_reset_inflight : cover property (@(posedge i_clk[3]) !i_rst_n[3] && port_busy[3]);
  end else begin : g_switched
    c_upstream_reset_inflight :
    cover property (@(posedge i_clk[0]) !i_rst_n[0] && port_busy[0]);
  end

  // ---- APB access in the first cycle after a core reset ----
  logic core_rst_q = 1'b0;

  always_ff @(posedge i_core_clk) core_rst_q <= !i_core_rst_n;

  c_apb_first_access :
  cover property (@(posedge i_core_clk) i_core_rst_n && core_rst_q && i_apb_psel);

endmodule
