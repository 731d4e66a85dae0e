// ============================================================================
// epm_host_ingress.sv  Core-side request intake and message checks
// ============================================================================

module epm_host_ingress
  import epm_pkg::*;
#(
    parameter  int LANES     = 1,
    parameter  int HOSTS     = 1,
    parameter  int LANE_BASE = 0,
    parameter  bit SWITCHED  = 1'b0,
    localparam int HOST_W    = (HOSTS > 1) ? $clog2(HOSTS) : 1,
    localparam int STAMP_W   = $clog2(HOSTS * TAGS)
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_flush,
    input logic [  HOST_ID_W:0] i_host_count,
    input logic [MAX_HOSTS-1:0] i_lat_enable,

    // Request crossing, read side
    input  logic         [LANES-1:0] i_req_empty,
    input  epm_req_msg_t [LANES-1:0] i_req_msg,
    input  logic         [LANES-1:0] i_req_overrun,
    output logic         [LANES-1:0] o_req_pop,

    // Messages popped with a credit
    output logic [LANES-1:0]             o_use_valid,
    output logic [LANES-1:0][HOST_W-1:0] o_use_host,
    output logic [LANES-1:0]             o_use_lat,

    // Tag table
    input  logic     [HOSTS-1:0][  TAGS-1:0] i_inflight,
    output logic     [LANES-1:0]             o_mark_valid,
    output logic     [LANES-1:0][HOST_W-1:0] o_mark_host,
    output epm_tag_t [LANES-1:0]             o_mark_tag,
    output logic     [LANES-1:0]             o_mark_lat,

    // Decoder
    output logic         [LANES-1:0] o_dec_valid,
    output epm_req_msg_t [LANES-1:0] o_dec_msg,
    output epm_status_e  [LANES-1:0] o_chk_status,

    // Message state aligned with the decoder errors
    output logic     [LANES-1:0]             o_err_expect,
    output logic     [LANES-1:0]             o_err_malformed,
    output logic     [LANES-1:0]             o_err_lat,
    output logic     [LANES-1:0][HOST_W-1:0] o_err_host,
    output epm_tag_t [LANES-1:0]             o_err_tag,

    // Arrival times of reads
    output logic [LAT_W-1:0]              o_now,
    output logic [LANES-1:0]              o_stamp_valid,
    output logic [LANES-1:0][STAMP_W-1:0] o_stamp_addr,
    output logic [LANES-1:0][  LAT_W-1:0] o_stamp_time,

    output epm_err_report_t [LANES-1:0] o_malformed,
    output logic                        o_protocol_err
);

  // ---- Host index and ID ----
  function automatic logic [HOST_W-1:0] host_index(epm_host_t host);
    logic unused_bits;
    unused_bits = ^host;
    return SWITCHED ? host[HOST_W-1:0] : '0;
  endfunction

  function automatic epm_host_t host_id(logic [HOST_W-1:0] index);
    return SWITCHED ? epm_host_t'(index) : epm_host_t'(LANE_BASE);
  endfunction

  // ---- Free-running time ----
  logic [LAT_W-1:0] now_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
    end
  end

  assign o_now = now_r;

  // ---- Pop and overrun drop ----
  // Every message is popped as soon as it crosses. A message that the host
  // side found beyond the host's credits is dropped here, before the decoder
  // sees it.
  logic         [LANES-1:0] pass;
  logic         [LANES-1:0] overflow;
  logic         [LANES-1:0] dec_valid_r;
  epm_req_msg_t [LANES-1:0] dec_msg_r;
  epm_req_msg_t [LANES-1:0] dec_msg_nxt;

  for (genvar l = 0; l < LANES; l++) begin : g_pop
    assign o_req_pop[l]   = !i_req_empty[l];
    assign pass[l]        = !i_req_empty[l] && !i_flush && !i_req_overrun[l];
    assign overflow[l]    = !i_req_empty[l] && !i_flush && i_req_overrun[l];
    assign o_use_valid[l] = pass[l];
    assign o_use_host[l]  = host_index(i_req_msg[l].host);
    assign o_use_lat[l]   = (i_req_msg[l].cls == CLASS_LAT);

    always_comb begin
      dec_msg_nxt[l] = i_req_msg[l];
      if (!SWITCHED) begin
        dec_msg_nxt[l].host = epm_host_t'(LANE_BASE);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r    <= '0;
      o_protocol_err <= 1'b0;
    end else begin
      dec_valid_r    <= pass;
      o_protocol_err <= |overflow;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (pass[l]) begin
        dec_msg_r[l] <= dec_msg_nxt[l];
      end
    end
  end

  assign o_dec_valid = dec_valid_r;
  assign o_dec_msg   = dec_msg_r;

  // ---- Message checks ----
  // They run alongside decoder stage 1. Lane 0 wins when both lanes bring the
  // same host and tag in one cycle.
  logic [LANES-1:0]             malformed;
  logic [LANES-1:0]             mark;
  logic [LANES-1:0][HOST_W-1:0] msg_host;
  logic [LANES-1:0]             opcode_bad;
  logic [LANES-1:0]             class_bad;
  logic [LANES-1:0]             host_bad;
  logic [LANES-1:0]             tag_busy;

  for (genvar l = 0; l < LANES; l++) begin : g_check
    assign msg_host[l]   = host_index(dec_msg_r[l].host);
    assign opcode_bad[l] = (dec_msg_r[l].opcode != OPC_READ) && (dec_msg_r[l].opcode != OPC_WRITE);
    assign class_bad[l]  = (dec_msg_r[l].cls == CLASS_LAT) && !i_lat_enable[host_id(msg_host[l])];
    assign host_bad[l]   = SWITCHED && ({1'b0, dec_msg_r[l].host} >= i_host_count);
  end

  always_comb begin
    tag_busy  = '0;
    malformed = '0;
    mark      = '0;
    for (int l = 0; l < LANES; l++) begin
      tag_busy[l] = i_inflight[msg_host[l]][dec_msg_r[l].tag];
      for (int j = 0; j < l; j++) begin
        if (mark[j] && (msg_host[j] == msg_host[l]) && (dec_msg_r[j].tag == dec_msg_r[l].tag)) begin
          tag_busy[l] = 1'b1;
        end
      end
      malformed[l] = opcode_bad[l] || class_bad[l] || host_bad[l] || tag_busy[l];
      mark[l]      = dec_valid_r[l] && !malformed[l];
    end
  end

  assign o_mark_valid = mark;
  assign o_mark_host  = msg_host;

  for (genvar l = 0; l < LANES; l++) begin : g_mark
    assign o_mark_tag[l] = dec_msg_r[l].tag;
    assign o_mark_lat[l] = (dec_msg_r[l].cls == CLASS_LAT);
  end

  // ---- Check results ----
  logic            [LANES-1:0]             check_valid_r;
  logic            [LANES-1:0]             check_malformed_r;
  logic            [LANES-1:0]             check_read_r;
  logic            [LANES-1:0]             check_lat_r;
  logic            [LANES-1:0][HOST_W-1:0] check_host_r;
  epm_tag_t        [LANES-1:0]             check_tag_r;
  logic            [LANES-1:0][ LAT_W-1:0] check_time_r;
  logic            [LANES-1:0]             err_expect_r;
  logic            [LANES-1:0]             err_malformed_r;
  logic            [LANES-1:0]             err_lat_r;
  logic            [LANES-1:0][HOST_W-1:0] err_host_r;
  epm_tag_t        [LANES-1:0]             err_tag_r;
  epm_err_report_t [LANES-1:0]             report_nxt;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      report_nxt[l]       = '0;
      report_nxt[l].valid = dec_valid_r[l] && malformed[l];
      report_nxt[l].kind  = ERR_MALFORMED;
      report_nxt[l].host  = host_id(msg_host[l]);
      report_nxt[l].haddr = dec_msg_r[l].addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r     <= '0;
      check_malformed_r <= '0;
      err_expect_r      <= '0;
      err_malformed_r   <= '0;
      o_malformed       <= '0;
    end else begin
      check_valid_r     <= dec_valid_r;
      check_malformed_r <= dec_valid_r & malformed;
      err_expect_r      <= check_valid_r;
      err_malformed_r   <= check_malformed_r;
      o_malformed       <= report_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      check_read_r[l] <= (dec_msg_r[l].opcode == OPC_READ);
      check_lat_r[l]  <= (dec_msg_r[l].cls == CLASS_LAT);
      check_host_r[l] <= msg_host[l];
      check_tag_r[l]  <= dec_msg_r[l].tag;
      check_time_r[l] <= now_r;
      err_lat_r[l]    <= check_lat_r[l];
      err_host_r[l]   <= check_host_r[l];
      err_tag_r[l]    <= check_tag_r[l];
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_result
    assign o_chk_status[l]  = check_malformed_r[l] ? STS_MALFORMED : STS_OK;
    assign o_stamp_valid[l] = check_valid_r[l] && !check_malformed_r[l] && check_read_r[l];
    assign o_stamp_time[l]  = check_time_r[l];

    if (HOSTS > 1) begin : g_stamp_host
      assign o_stamp_addr[l] = {check_host_r[l], check_tag_r[l]};
    end else begin : g_stamp_tag
      assign o_stamp_addr[l] = check_tag_r[l];
    end
  end

  assign o_err_expect    = err_expect_r;
  assign o_err_malformed = err_malformed_r;
  assign o_err_lat       = err_lat_r;
  assign o_err_host      = err_host_r;
  assign o_err_tag       = err_tag_r;

  // ---- Inputs not used by every build ----
  logic unused_inputs;

  assign unused_inputs = ^{i_host_count, i_lat_enable};

  // ---- Assertions ----
`ifndef SYNTHESIS
  for (genvar l = 0; l < LANES; l++) begin : g_checks
    a_status_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        {dec_valid_r[l], check_valid_r[l], check_malformed_r[l]}
    ))
    else $error("epm_host_ingress: control state unknown");

    a_no_decode_in_flush :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> !pass[l])
    else $error("epm_host_ingress: message passed while the port flushes");
  end
`endif

endmodule
