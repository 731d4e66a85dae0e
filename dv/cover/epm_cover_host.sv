// ============================================================================
// epm_cover_host.sv  Test-plan cover points of one host lane
// ============================================================================

module epm_cover_host
  import epm_pkg::*;
#(
    parameter bit SWITCHED = 1'b0
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_req_valid,
    input epm_req_msg_t i_req_msg,
    input logic         i_credit_valid,
    input epm_credit_t  i_credit,
    input logic         i_rsp_valid,
    input epm_rsp_msg_t i_rsp_msg
);

  // ---- Opcodes and classes ----
  c_op_read : cover property (@(posedge i_clk) i_req_valid && (i_req_msg.opcode == OPC_READ));
  c_op_write : cover property (@(posedge i_clk) i_req_valid && (i_req_msg.opcode == OPC_WRITE));
  c_op_other :
  cover property (@(posedge i_clk)
    i_req_valid && (i_req_msg.opcode != OPC_READ) && (i_req_msg.opcode != OPC_WRITE));
  c_class_bw : cover property (@(posedge i_clk) i_req_valid && (i_req_msg.cls == CLASS_BW));
  c_class_lat : cover property (@(posedge i_clk) i_req_valid && (i_req_msg.cls == CLASS_LAT));

  // ---- Response status ----
  c_sts_ok : cover property (@(posedge i_clk) i_rsp_valid && (i_rsp_msg.status == STS_OK));
  c_sts_malformed :
  cover property (@(posedge i_clk) i_rsp_valid && (i_rsp_msg.status == STS_MALFORMED));
  c_sts_access : cover property (@(posedge i_clk) i_rsp_valid && (i_rsp_msg.status == STS_ACCESS));
  c_rsp_poison : cover property (@(posedge i_clk) i_rsp_valid && i_rsp_msg.poison);

  // ---- First access after a host reset ----
  // A port accepts its first message only in the cycle after the first
  // credit of the message's host and class, so the first access after a
  // reset is a request in that cycle. The direct build ignores the host
  // field, so there the class alone selects the credit.
  localparam int KEYS = 2 * MAX_HOSTS;

  logic [KEYS-1:0] credit_seen_r = '0;
  logic [KEYS-1:0] credit_first_r = '0;
  logic [KEYS-1:0] credit_now;
  int              credit_key;
  int              req_key;

  always_comb begin
    credit_key = SWITCHED ? 2 * int'(i_credit.host) + int'(i_credit.cls) : int'(i_credit.cls);
    req_key    = SWITCHED ? 2 * int'(i_req_msg.host) + int'(i_req_msg.cls) : int'(i_req_msg.cls);
    credit_now = '0;
    if (i_credit_valid && !credit_seen_r[credit_key]) credit_now[credit_key] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_seen_r  <= '0;
      credit_first_r <= '0;
    end else begin
      credit_seen_r  <= credit_seen_r | credit_now;
      credit_first_r <= credit_now;
    end
  end

  c_host_first_access :
  cover property (@(posedge i_clk) i_rst_n && i_req_valid && credit_first_r[req_key]);

  // ---- Reserved status ----
  // ABORT is reserved and never sent, so it is an assertion, not a cover point.
  // The lane starts from random state, so it is checked from the first reset on.
  bit reset_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  a_no_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
    i_rsp_valid |-> (i_rsp_msg.status != STS_ABORT))
  else $error("epm_cover_host: response with the reserved ABORT status");

endmodule
