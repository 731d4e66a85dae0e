// ============================================================================
// epm_qos_fetch.sv  Pool read cycle and admission stage B
// ============================================================================

module epm_qos_fetch
  import epm_pkg::*;
#(
    parameter  int NLANES       = 4,
    parameter  bit SWITCHED     = 1'b0,
    parameter  int NPOOLS       = 4,
    parameter  int POOL_SLOTS   = 32,
    parameter  int BANK_SLOTS   = 32,
    parameter  int QUEUE_W      = 3,
    localparam int SLOT_W       = $clog2(POOL_SLOTS),
    localparam int BANK_SLOT_W  = $clog2(BANK_SLOTS),
    localparam int POOL_W       = (NPOOLS > 1) ? $clog2(NPOOLS) : 1,
    localparam int LANE_INDEX_W = $clog2(NLANES)
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [NLANES-1:0] i_lane_flush,

    // Grants of stage A
    input logic [1:0]              i_grant_valid,
    input logic [1:0]              i_grant_queue,
    input logic [1:0]              i_grant_flushed,
    input logic [1:0]              i_grant_clear,
    input logic [1:0]              i_grant_scrub,
    input logic [1:0][QUEUE_W-1:0] i_grant_index,
    input logic [1:0][ SLOT_W-1:0] i_grant_slot,
    input logic [1:0][   SC_W-1:0] i_grant_sc,
    input logic [1:0]              i_grant_write,

    // Empty bypass, in its stage B cycle
    input logic         i_bypass_valid,
    input epm_dec_req_t i_bypass_req,

    // Background heads
    input epm_dec_req_t i_clear_req,
    input epm_dec_req_t i_scrub_req,
    input epm_line_t    i_scrub_data,

    // Pool headers, write data and slot release
    input  epm_dec_req_t [NPOOLS-1:0][ POOL_SLOTS-1:0] i_header,
    output logic         [NLANES-1:0]                  o_rd_en,
    output logic         [NLANES-1:0][BANK_SLOT_W-1:0] o_rd_index,
    input  epm_line_t    [NLANES-1:0]                  i_rd_data,
    output logic         [NPOOLS-1:0][            1:0] o_release_valid,
    output logic         [       1:0][     SLOT_W-1:0] o_release_slot,

    // Grants on their way to the tracker
    output logic [1:0]           o_fetch_valid,
    output logic [1:0][SC_W-1:0] o_fetch_sc,
    output logic [1:0]           o_fetch_write,
    output logic [1:0]           o_stage_valid,
    output logic [1:0][SC_W-1:0] o_stage_sc,
    output logic [1:0]           o_stage_write,
    output logic [1:0]           o_fetch_clear,
    output logic [1:0]           o_defer_valid,
    output logic [1:0][SC_W-1:0] o_defer_sc,
    output logic                 o_defer_busy,
    output logic                 o_scrub_fetch,
    output logic                 o_scrub_pop,

    // Host reads dropped by a lane flush
    output epm_retire_evt_t [3:0] o_kill_retire,

    // Admission stage B and credits
    output logic            [1:0] o_adm_valid,
    output epm_dec_req_t    [1:0] o_adm_req,
    output epm_line_t       [1:0] o_adm_data,
    output epm_credit_evt_t [1:0] o_credit_evt
);

  // ---- Data sources at stage B ----
  localparam logic [1:0] DATA_ZERO = 2'd0;
  localparam logic [1:0] DATA_POOL = 2'd1;
  localparam logic [1:0] DATA_SCRUB = 2'd2;

  // A direct pool is one host on one lane
  function automatic logic [POOL_W-1:0] pool_of(logic [QUEUE_W-1:0] queue);
    logic unused_bits;
    unused_bits = ^queue;
    return SWITCHED ? '0 : POOL_W'(queue >> 1);
  endfunction

  // ---- Pool read and stage B registers ----
  logic            [1:0]                   fetch_valid_r;
  logic            [1:0]                   fetch_queue_grant_r;
  logic            [1:0]                   fetch_flushed_r;
  logic            [1:0]                   fetch_clear_r;
  logic            [1:0]                   fetch_scrub_r;
  logic            [1:0][     QUEUE_W-1:0] fetch_queue_r;
  logic            [1:0][      SLOT_W-1:0] fetch_slot_r;
  logic            [1:0][        SC_W-1:0] fetch_sc_r;
  logic            [1:0]                   fetch_write_r;
  epm_dec_req_t                            fetch_clear_req_r;
  logic            [1:0]                   adm_valid_r;
  epm_dec_req_t    [1:0]                   adm_req_r;
  logic            [1:0][             1:0] adm_source_r;
  logic            [1:0][LANE_INDEX_W-1:0] adm_lane_r;
  epm_credit_evt_t [1:0]                   credit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r       <= '0;
      fetch_queue_grant_r <= '0;
      fetch_flushed_r     <= '0;
      fetch_clear_r       <= '0;
      fetch_scrub_r       <= '0;
      fetch_queue_r       <= '0;
      fetch_slot_r        <= '0;
      fetch_sc_r          <= '0;
      fetch_write_r       <= '0;
      fetch_clear_req_r   <= '0;
    end else begin
      fetch_valid_r       <= i_grant_valid;
      fetch_queue_grant_r <= i_grant_queue;
      fetch_flushed_r     <= i_grant_flushed;
      fetch_clear_r       <= i_grant_clear;
      fetch_scrub_r       <= i_grant_scrub;
      fetch_queue_r       <= i_grant_index;
      fetch_slot_r        <= i_grant_slot;
      fetch_sc_r          <= i_grant_sc;
      fetch_write_r       <= i_grant_write;
      fetch_clear_req_r   <= i_clear_req;
    end
  end


  // ---- Pool read cycle ----
  // The granted slot's header and write data are read here, and the slot is
  // freed at the end of the cycle. A grant made in the cycle its port was
  // flushed is dropped here, and its slot was already freed by the flush.
  epm_dec_req_t    [1:0]                   fetch_req;
  logic            [1:0]                   fetch_kill;
  epm_lane_t       [1:0]                   fetch_lane;
  logic            [1:0][LANE_INDEX_W-1:0] fetch_lane_index;
  logic            [1:0][      POOL_W-1:0] fetch_pool;
  epm_credit_evt_t [1:0]                   fetch_credit;

  for (genvar k = 0; k < 2; k++) begin : g_fetch_map
    if (SWITCHED) begin : g_switched
      assign fetch_lane[k] = epm_lane_t'(fetch_slot_r[k][SLOT_W-1]);
    end else begin : g_direct
      assign fetch_lane[k] = epm_lane_t'(fetch_queue_r[k][QUEUE_W-1:1]);
    end
    assign fetch_lane_index[k] = fetch_lane[k][LANE_INDEX_W-1:0];
    assign fetch_pool[k]       = pool_of(fetch_queue_r[k]);
  end

  always_comb begin
    o_rd_en         = '0;
    o_rd_index      = '0;
    o_release_valid = '0;
    o_release_slot  = fetch_slot_r;
    for (int k = 0; k < 2; k++) begin
      epm_dec_req_t header;

      header = i_header[fetch_pool[k]][fetch_slot_r[k]];
      fetch_kill[k] = fetch_valid_r[k] && fetch_queue_grant_r[k] &&
          (i_lane_flush[fetch_lane_index[k]] || fetch_flushed_r[k]);

      fetch_req[k] = header;
      fetch_req[k].source = SRC_HOST;
      fetch_req[k].is_write = fetch_write_r[k];
      fetch_req[k].cls = epm_class_e'(fetch_queue_r[k][0]);
      fetch_req[k].lane = fetch_lane[k];
      fetch_req[k].host = epm_host_t'(fetch_queue_r[k][QUEUE_W-1:1]);
      fetch_req[k].sc = fetch_sc_r[k];
      if (fetch_clear_r[k]) begin
        fetch_req[k]        = fetch_clear_req_r;
        fetch_req[k].source = SRC_CLEAR;
      end else if (fetch_scrub_r[k]) begin
        fetch_req[k]        = i_scrub_req;
        fetch_req[k].source = SRC_SCRUB;
      end

      fetch_credit[k].valid = fetch_valid_r[k] && fetch_queue_grant_r[k] && !fetch_kill[k];
      fetch_credit[k].lane  = fetch_lane[k];
      fetch_credit[k].host  = fetch_req[k].host;
      fetch_credit[k].cls   = fetch_req[k].cls;

      if (fetch_valid_r[k] && fetch_queue_grant_r[k] && !fetch_flushed_r[k]) begin
        o_release_valid[fetch_pool[k]][k] = 1'b1;
        if (fetch_write_r[k] && !fetch_kill[k]) begin
          o_rd_en[fetch_lane_index[k]]    = 1'b1;
          o_rd_index[fetch_lane_index[k]] = fetch_slot_r[k][BANK_SLOT_W-1:0];
        end
      end
    end
  end

  // ---- Stage B ----
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adm_valid_r  <= '0;
      adm_req_r    <= '0;
      adm_source_r <= '0;
      adm_lane_r   <= '0;
      credit_r     <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        adm_valid_r[k] <= fetch_valid_r[k] && !fetch_kill[k];
        adm_req_r[k]   <= fetch_req[k];
        adm_lane_r[k]  <= fetch_lane_index[k];
        if (fetch_scrub_r[k]) begin
          adm_source_r[k] <= DATA_SCRUB;
        end else if (fetch_queue_grant_r[k] && fetch_write_r[k]) begin
          adm_source_r[k] <= DATA_POOL;
        end else begin
          adm_source_r[k] <= DATA_ZERO;
        end
        credit_r[k] <= fetch_credit[k];
      end
    end
  end

  // ---- Deferred zero writes ----
  // A bypass may meet zero writes of the clear granted in the cycle before
  // it. They are held for one cycle and enter stage B behind the bypassed
  // read, and the writes fetched meanwhile are held in turn, so the clear
  // keeps its order. Stage A grants nothing in the cycle after a bypass, so
  // the hold empties two cycles later.
  logic         [1:0] defer_valid_r;
  epm_dec_req_t [1:0] defer_req_r;
  logic               defer_busy;
  logic         [1:0] defer_take;

  assign defer_busy = (defer_valid_r != '0);
  assign defer_take = (i_bypass_valid || defer_busy) ? adm_valid_r : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      defer_valid_r <= '0;
      defer_req_r   <= '0;
    end else begin
      defer_valid_r <= defer_take;
      defer_req_r   <= adm_req_r;
    end
  end

  // ---- Bypassed read ----
  // The bypass enters stage B in place 0 from its own arrival register.
  logic            [1:0]      stage_valid;
  epm_dec_req_t    [1:0]      stage_req;
  logic            [1:0][1:0] stage_source;
  epm_credit_evt_t [1:0]      stage_credit;

  always_comb begin
    stage_valid  = adm_valid_r;
    stage_req    = adm_req_r;
    stage_source = adm_source_r;
    stage_credit = credit_r;
    if (i_bypass_valid || defer_busy) begin
      stage_valid  = defer_valid_r;
      stage_req    = defer_req_r;
      stage_source = {DATA_ZERO, DATA_ZERO};
      stage_credit = '0;
    end
    if (i_bypass_valid) begin
      stage_valid[0]        = 1'b1;
      stage_req[0]          = i_bypass_req;
      stage_credit[0].valid = 1'b1;
      stage_credit[0].lane  = i_bypass_req.lane;
      stage_credit[0].host  = i_bypass_req.host;
      stage_credit[0].cls   = i_bypass_req.cls;
    end
  end

  logic [1:0] adm_kill;

  assign o_scrub_pop = (stage_valid[0] && (stage_source[0] == DATA_SCRUB)) ||
      (stage_valid[1] && (stage_source[1] == DATA_SCRUB));

  for (genvar k = 0; k < 2; k++) begin : g_stage_b
    assign adm_kill[k] = stage_valid[k] && (stage_req[k].source == SRC_HOST) &&
        i_lane_flush[stage_req[k].lane[LANE_INDEX_W-1:0]];
    assign o_adm_valid[k] = stage_valid[k] && !adm_kill[k];
    assign o_adm_req[k] = stage_req[k];

    always_comb begin
      case (stage_source[k])
        DATA_POOL:  o_adm_data[k] = i_rd_data[adm_lane_r[k]];
        DATA_SCRUB: o_adm_data[k] = i_scrub_data;
        default:    o_adm_data[k] = '0;
      endcase
    end

    always_comb begin
      o_credit_evt[k] = stage_credit[k];
      o_credit_evt[k].valid = stage_credit[k].valid &&
          !i_lane_flush[stage_credit[k].lane[LANE_INDEX_W-1:0]];
    end

    // A host read dropped by a lane flush after its grant retires here
    assign o_kill_retire[k].valid   = fetch_kill[k] && !fetch_write_r[k];
    assign o_kill_retire[k].host    = epm_host_t'(fetch_queue_r[k][QUEUE_W-1:1]);
    assign o_kill_retire[k+2].valid = adm_kill[k] && !stage_req[k].is_write;
    assign o_kill_retire[k+2].host  = stage_req[k].host;
  end

  // ---- Pipeline state ----
  assign o_fetch_valid = fetch_valid_r;
  assign o_fetch_sc    = fetch_sc_r;
  assign o_fetch_write = fetch_write_r;
  assign o_scrub_fetch = (fetch_valid_r & fetch_scrub_r) != '0;
  assign o_fetch_clear = fetch_clear_r;
  assign o_defer_valid = defer_take;
  assign o_defer_busy  = defer_busy;

  for (genvar k = 0; k < 2; k++) begin : g_defer
    assign o_defer_sc[k] = adm_req_r[k].sc;
  end

  for (genvar k = 0; k < 2; k++) begin : g_stage
    assign o_stage_valid[k] = stage_valid[k];
    assign o_stage_sc[k]    = stage_req[k].sc;
    assign o_stage_write[k] = stage_req[k].is_write;
  end

  // ---- Assertions ----
`ifndef SYNTHESIS
  a_bypass_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bypass_valid |-> !defer_busy)
  else $error("epm_qos: bypass meets deferred zero writes in stage B");

  for (genvar k = 0; k < 2; k++) begin : g_defer_checks
    a_defer_clear_only :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      defer_take[k] |-> adm_req_r[k].source == SRC_CLEAR && adm_req_r[k].is_write &&
        adm_source_r[k] == DATA_ZERO)
    else $error("epm_qos: deferred request %0d is not a zero write of the clear", k);
  end

  a_defer_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) defer_busy |-> ##2 !defer_busy)
  else $error("epm_qos: deferred zero writes held for more than two cycles");

  a_one_pool_write_per_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    &(fetch_valid_r & fetch_queue_grant_r & fetch_write_r) |-> fetch_lane[0] != fetch_lane[1])
  else $error("epm_qos: two pool writes from one bank");

`endif

endmodule
