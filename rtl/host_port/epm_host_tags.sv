// ============================================================================
// epm_host_tags.sv  In-flight tags and pending short responses
// ============================================================================

module epm_host_tags
  import epm_pkg::*;
#(
    parameter  int LANES      = 1,
    parameter  int HOSTS      = 1,
    localparam int HOST_W     = (HOSTS > 1) ? $clog2(HOSTS) : 1,
    localparam int LANE_IDX_W = (LANES > 1) ? $clog2(LANES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Tags marked by the message checks
    input logic     [LANES-1:0]             i_mark_valid,
    input logic     [LANES-1:0][HOST_W-1:0] i_mark_host,
    input epm_tag_t [LANES-1:0]             i_mark_tag,
    input logic     [LANES-1:0]             i_mark_lat,

    // Write completions and admission rejects
    input logic     [1:0]                 i_short_valid,
    input logic     [1:0][LANE_IDX_W-1:0] i_short_lane,
    input logic     [1:0][    HOST_W-1:0] i_short_host,
    input epm_tag_t [1:0]                 i_short_tag,
    input logic     [1:0]                 i_short_error,
    input logic     [1:0]                 i_short_write,

    // Responses taken by the lanes
    input logic     [LANES-1:0]             i_take_valid,
    input logic     [LANES-1:0]             i_take_short,
    input logic     [LANES-1:0][HOST_W-1:0] i_take_host,
    input epm_tag_t [LANES-1:0]             i_take_tag,

    output logic [LANES-1:0][HOSTS-1:0][TAGS-1:0] o_pending,
    output logic [LANES-1:0][HOSTS-1:0]           o_pending_lat,
    output logic [LANES-1:0][HOSTS-1:0]           o_pending_any,
    output logic [HOSTS-1:0][ TAGS-1:0]           o_inflight,
    output logic [HOSTS-1:0][ TAGS-1:0]           o_lat,
    output logic [HOSTS-1:0][ TAGS-1:0]           o_error,
    output logic [HOSTS-1:0][ TAGS-1:0]           o_write
);

  // ---- State ----
  logic [HOSTS-1:0][ TAGS-1:0]           inflight_r;
  logic [HOSTS-1:0][ TAGS-1:0]           inflight_nxt;
  logic [LANES-1:0][HOSTS-1:0][TAGS-1:0] pending_r;
  logic [LANES-1:0][HOSTS-1:0][TAGS-1:0] pending_nxt;
  logic [LANES-1:0][HOSTS-1:0]           pending_lat_r;
  logic [LANES-1:0][HOSTS-1:0]           pending_any_r;
  logic [HOSTS-1:0][ TAGS-1:0]           lat_r;
  logic [HOSTS-1:0][ TAGS-1:0]           error_r;
  logic [HOSTS-1:0][ TAGS-1:0]           write_r;
  logic [      1:0]                      short_ok;

  // Admission responses for a tag that is not in flight are dropped
  for (genvar k = 0; k < 2; k++) begin : g_short_ok
    assign short_ok[k] = i_short_valid[k] && inflight_r[i_short_host[k]][i_short_tag[k]];
  end

  // ---- Taken responses ----
  // A take is registered and cleared from the table one cycle later, which
  // keeps the lanes' picks off the decode into every tag bit. Until then the
  // lane's pending view masks the taken tag out, so it is never picked twice.
  // The in-flight bit stays set for that cycle, which is safe because the host
  // cannot reuse the tag before the response has crossed to it.
  logic     [LANES-1:0]                       take_valid_r;
  logic     [LANES-1:0]                       take_short_r;
  logic     [LANES-1:0][HOST_W-1:0]           take_host_r;
  epm_tag_t [LANES-1:0]                       take_tag_r;
  logic     [LANES-1:0][ HOSTS-1:0][TAGS-1:0] pending_view;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_valid_r <= '0;
      take_short_r <= '0;
    end else begin
      take_valid_r <= i_take_valid & {LANES{!i_flush}};
      take_short_r <= i_take_short & {LANES{!i_flush}};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (i_take_valid[l]) begin
        take_host_r[l] <= i_take_host[l];
        take_tag_r[l]  <= i_take_tag[l];
      end
    end
  end

  always_comb begin
    pending_view = pending_r;
    for (int l = 0; l < LANES; l++) begin
      if (take_short_r[l]) begin
        pending_view[l][take_host_r[l]][take_tag_r[l]] = 1'b0;
      end
    end
  end

  // ---- Next state ----
  always_comb begin
    inflight_nxt = inflight_r;
    pending_nxt  = pending_view;

    for (int l = 0; l < LANES; l++) begin
      if (take_valid_r[l]) begin
        inflight_nxt[take_host_r[l]][take_tag_r[l]] = 1'b0;
      end
    end

    for (int l = 0; l < LANES; l++) begin
      if (i_mark_valid[l]) begin
        inflight_nxt[i_mark_host[l]][i_mark_tag[l]] = 1'b1;
      end
    end

    for (int k = 0; k < 2; k++) begin
      if (short_ok[k]) begin
        pending_nxt[i_short_lane[k]][i_short_host[k]][i_short_tag[k]] = 1'b1;
      end
    end

    if (i_flush) begin
      inflight_nxt = '0;
      pending_nxt  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
      pending_r  <= '0;
    end else begin
      inflight_r <= inflight_nxt;
      pending_r  <= pending_nxt;
    end
  end

  // ---- Per-tag fields ----
  // Written only with the bit that validates them, so they need no reset.
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (i_mark_valid[l]) begin
        lat_r[i_mark_host[l]][i_mark_tag[l]] <= i_mark_lat[l];
      end
    end
    for (int k = 0; k < 2; k++) begin
      if (short_ok[k]) begin
        error_r[i_short_host[k]][i_short_tag[k]] <= i_short_error[k];
        write_r[i_short_host[k]][i_short_tag[k]] <= i_short_write[k];
      end
    end
  end

  // ---- Host summaries ----
  // Registered from the pending view, so a host whose last response was just
  // taken still shows as pending for one cycle. The lane then finds an empty
  // row and picks nothing, which costs a cycle but never a wrong response.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_lat_r <= '0;
      pending_any_r <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        for (int h = 0; h < HOSTS; h++) begin
          pending_lat_r[l][h] <= |(pending_view[l][h] & lat_r[h]);
          pending_any_r[l][h] <= |pending_view[l][h];
        end
      end
    end
  end

  assign o_pending     = pending_view;
  assign o_pending_lat = pending_lat_r;
  assign o_pending_any = pending_any_r;
  assign o_inflight    = inflight_r;
  assign o_lat         = lat_r;
  assign o_error       = error_r;
  assign o_write       = write_r;

  // ---- Assertions ----
`ifndef SYNTHESIS
  for (genvar l = 0; l < LANES; l++) begin : g_lane_checks
    a_mark_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_mark_valid[l] |-> !inflight_r[i_mark_host[l]][i_mark_tag[l]])
    else $error("epm_host_tags: tag marked while already in flight");

    a_take_inflight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_take_valid[l] |-> inflight_r[i_take_host[l]][i_take_tag[l]])
    else $error("epm_host_tags: response taken for a tag not in flight");

    a_take_short_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_take_short[l] |-> i_take_valid[l] && pending_view[l][i_take_host[l]][i_take_tag[l]])
    else $error("epm_host_tags: short response taken that is not pending");

    for (genvar m = 0; m < LANES; m++) begin : g_retake
      a_take_once :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
        i_take_valid[l] && take_valid_r[m] |->
            (i_take_host[l] != take_host_r[m]) || (i_take_tag[l] != take_tag_r[m]))
      else $error("epm_host_tags: response taken again in the cycle before its tag clears");
    end

    a_pending_inflight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (pending_r[l] & ~inflight_r) == '0)
    else $error("epm_host_tags: short response pending for a tag not in flight");
  end

  for (genvar k = 0; k < 2; k++) begin : g_short_checks
    a_short_inflight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_short_valid[k] |-> inflight_r[i_short_host[k]][i_short_tag[k]])
    else $error("epm_host_tags: admission response for a tag not in flight");

    a_short_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      short_ok[k] |-> !pending_r[i_short_lane[k]][i_short_host[k]][i_short_tag[k]])
    else $error("epm_host_tags: second admission response for one tag");
  end

  a_short_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (&i_short_valid) |-> (i_short_host[0] != i_short_host[1]) || (i_short_tag[0] != i_short_tag[1]))
  else $error("epm_host_tags: two admission responses for one tag in a cycle");

`endif

endmodule
