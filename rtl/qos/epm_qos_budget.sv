// ============================================================================
// epm_qos_budget.sv  Tracker room and outstanding-read limits
// ============================================================================

module epm_qos_budget
  import epm_pkg::*;
#(
    parameter int NHOSTS  = 4,
    parameter int RETIRES = 14,
    parameter int LIMIT_W = 9
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings of the next cycle
    input logic [4:0]                   i_rsv_read,
    input logic [4:0]                   i_rsv_write,
    input logic [NHOSTS-1:0][LIMIT_W-1:0] i_read_limit,

    // Tracker room and this cycle's use of it
    input logic [SUBCHANNELS-1:0][ENTRY_W:0] i_free_read,
    input logic [SUBCHANNELS-1:0][ENTRY_W:0] i_free_write,
    input logic [SUBCHANNELS-1:0][      1:0] i_busy_read,
    input logic [SUBCHANNELS-1:0][      1:0] i_busy_write,
    input logic [SUBCHANNELS-1:0]            i_grant_read,
    input logic [SUBCHANNELS-1:0]            i_grant_write,

    // Room per subchannel, this cycle and the next
    output logic [SUBCHANNELS-1:0] o_read_ok_lat,
    output logic [SUBCHANNELS-1:0] o_read_ok_bw,
    output logic [SUBCHANNELS-1:0] o_write_ok_lat,
    output logic [SUBCHANNELS-1:0] o_write_ok_bw,
    output logic [SUBCHANNELS-1:0] o_read_ok_lat_nxt,
    output logic [SUBCHANNELS-1:0] o_read_ok_bw_nxt,
    output logic [SUBCHANNELS-1:0] o_write_ok_lat_nxt,
    output logic [SUBCHANNELS-1:0] o_write_ok_bw_nxt,
    output logic [SUBCHANNELS-1:0] o_clear_idle_ok_nxt,

    // Outstanding reads per host
    input  epm_retire_evt_t [RETIRES-1:0]      i_retire,
    input  logic            [ NHOSTS-1:0][1:0] i_read_grants,
    output logic            [ NHOSTS-1:0]      o_below_one,
    output logic            [ NHOSTS-1:0]      o_below_one_nxt,
    output logic            [ NHOSTS-1:0]      o_below_two_nxt
);

  localparam int ROOM_W = ENTRY_W + 3;

  // Writes a subchannel may hold before an idle-capacity zero write waits, kept
  // well under the drain watermark so the clear never starts a drain itself.
  localparam int CLEAR_IDLE_WRITES = 8;

  // ---- Tracker room ----
  // The room of the next cycle is this cycle's free count less every grant
  // still on its way to stage B, this cycle's grant included. A retirement is
  // seen a cycle late, which only delays a grant.
  logic [SUBCHANNELS-1:0] read_ok_lat_r;
  logic [SUBCHANNELS-1:0] read_ok_bw_r;
  logic [SUBCHANNELS-1:0] write_ok_lat_r;
  logic [SUBCHANNELS-1:0] write_ok_bw_r;

  for (genvar sc = 0; sc < SUBCHANNELS; sc++) begin : g_room
    logic [ROOM_W-1:0] free_read;
    logic [ROOM_W-1:0] free_write;
    logic [ROOM_W-1:0] read_busy   [2];
    logic [ROOM_W-1:0] write_busy  [2];
    logic [       1:0] read_lat;
    logic [       1:0] read_bw;
    logic [       1:0] write_lat;
    logic [       1:0] write_bw;
    logic [       1:0] write_idle;

    assign free_read  = ROOM_W'(i_free_read[sc]);
    assign free_write = ROOM_W'(i_free_write[sc]);

    // Both grant outcomes are compared before the grant is known
    for (genvar granted = 0; granted < 2; granted++) begin : g_option
      assign read_busy[granted]  = ROOM_W'(i_busy_read[sc]) + ROOM_W'(granted);
      assign write_busy[granted] = ROOM_W'(i_busy_write[sc]) + ROOM_W'(granted);
      assign read_lat[granted]   = free_read > read_busy[granted];
      assign read_bw[granted]    = free_read > read_busy[granted] + ROOM_W'(i_rsv_read);
      assign write_lat[granted]  = free_write > write_busy[granted];
      assign write_bw[granted]   = free_write > write_busy[granted] + ROOM_W'(i_rsv_write);
      assign write_idle[granted] = free_write >
          write_busy[granted] + ROOM_W'(PART_ENTRIES - CLEAR_IDLE_WRITES);
    end

    assign o_read_ok_lat_nxt[sc]  = read_lat[i_grant_read[sc]];
    assign o_read_ok_bw_nxt[sc]   = read_bw[i_grant_read[sc]];
    assign o_write_ok_lat_nxt[sc] = write_lat[i_grant_write[sc]];
    assign o_write_ok_bw_nxt[sc]  = write_bw[i_grant_write[sc]];

    // No read anywhere on the subchannel and few writes
    assign o_clear_idle_ok_nxt[sc] = (i_busy_read[sc] == '0) && !i_grant_read[sc] &&
        (int'(i_free_read[sc]) == PART_ENTRIES) && write_idle[i_grant_write[sc]] &&
        write_bw[i_grant_write[sc]];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_ok_lat_r  <= '0;
      read_ok_bw_r   <= '0;
      write_ok_lat_r <= '0;
      write_ok_bw_r  <= '0;
    end else begin
      read_ok_lat_r  <= o_read_ok_lat_nxt;
      read_ok_bw_r   <= o_read_ok_bw_nxt;
      write_ok_lat_r <= o_write_ok_lat_nxt;
      write_ok_bw_r  <= o_write_ok_bw_nxt;
    end
  end

  assign o_read_ok_lat  = read_ok_lat_r;
  assign o_read_ok_bw   = read_ok_bw_r;
  assign o_write_ok_lat = write_ok_lat_r;
  assign o_write_ok_bw  = write_ok_bw_r;

  // ---- Outstanding reads ----
  logic [NHOSTS-1:0][LIMIT_W-1:0] reads_r;
  logic [NHOSTS-1:0][        3:0] retire_count_r;
  logic [NHOSTS-1:0]              below_one_r;

  for (genvar host = 0; host < NHOSTS; host++) begin : g_reads
    logic [        3:0] retire_count;
    logic [LIMIT_W-1:0] settled;
    logic [LIMIT_W+1:0] option           [3];
    logic [        2:0] option_below_one;
    logic [        2:0] option_below_two;

    always_comb begin
      retire_count = '0;
      for (int e = 0; e < RETIRES; e++) begin
        retire_count = retire_count + 4'(i_retire[e].valid && (int'(i_retire[e].host) == host));
      end
    end

    assign settled = reads_r[host] - LIMIT_W'(retire_count_r[host]);

    // The three possible counts are compared before the grants are known
    for (genvar inc = 0; inc < 3; inc++) begin : g_option
      assign option[inc] = (LIMIT_W + 2)'(settled) + (LIMIT_W + 2)'(inc);
      assign option_below_one[inc] = option[inc] < (LIMIT_W + 2)'(i_read_limit[host]);
      assign option_below_two[inc] = option[inc] + 1'b1 < (LIMIT_W + 2)'(i_read_limit[host]);
    end

    assign o_below_one_nxt[host] = option_below_one[i_read_grants[host]];
    assign o_below_two_nxt[host] = option_below_two[i_read_grants[host]];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        reads_r[host]        <= '0;
        retire_count_r[host] <= '0;
        below_one_r[host]    <= 1'b0;
      end else begin
        reads_r[host]        <= LIMIT_W'(option[i_read_grants[host]]);
        retire_count_r[host] <= retire_count;
        below_one_r[host]    <= o_below_one_nxt[host];
      end
    end
  end

  assign o_below_one = below_one_r;

  // ---- Assertions ----
`ifndef SYNTHESIS
  for (genvar host = 0; host < NHOSTS; host++) begin : g_host_checks
    a_reads_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reads_r[host] >= LIMIT_W'(retire_count_r[host]))
    else $error("epm_qos_budget: host %0d retired more reads than it was granted", host);

    a_grants_in_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_grants[host] != 2'd3)
    else $error("epm_qos_budget: three read grants to host %0d in one cycle", host);
  end

  for (genvar sc = 0; sc < SUBCHANNELS; sc++) begin : g_sc_checks
    a_one_grant_per_subchannel :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_grant_read[sc] && i_grant_write[sc]))
    else $error("epm_qos_budget: two grants to subchannel %0d", sc);
  end
`endif

endmodule
