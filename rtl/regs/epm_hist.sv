// ============================================================================
// epm_hist.sv  Read-latency histogram of one lane
// ============================================================================

module epm_hist
  import epm_pkg::*;
#(
    parameter  int HOSTS  = 16,
    parameter  int WIDTH  = 32,
    localparam int DEPTH  = HOSTS * BINS,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic            [       3:0] i_shift,
    input  logic                         i_clear,
    input  epm_lat_sample_t              i_sample,
    input  logic                         i_apb_read,
    input  logic            [ADDR_W-1:0] i_apb_addr,
    output logic            [ WIDTH-1:0] o_apb_data
);

  localparam int SAMPLE_DEPTH = 4;
  localparam int BIN_W = $clog2(BINS);

  // ---- Bin of a sample ----
  logic [ LAT_W-1:0] scaled;
  logic [ BIN_W-1:0] bin;
  logic [ADDR_W-1:0] sample_addr;

  assign scaled = i_sample.cycles >> i_shift;
  assign bin    = (scaled >= LAT_W'(BINS - 1)) ? BIN_W'(BINS - 1) : scaled[BIN_W-1:0];

  if (HOSTS > 1) begin : g_multi_host
    assign sample_addr = {i_sample.host[$clog2(HOSTS)-1:0], bin};
  end else begin : g_one_host
    // One host per lane in the direct build, so the host field is not needed
    logic unused_host;
    assign unused_host = ^i_sample.host;
    assign sample_addr = bin;
  end

  // ---- Sample queue ----
  // The APB read takes the RAM read port first; samples wait here meanwhile.
  logic                              queue_full;
  logic                              queue_empty;
  logic [                ADDR_W-1:0] queue_addr;
  logic                              queue_pop;
  logic [$clog2(SAMPLE_DEPTH+1)-1:0] queue_count;

  epm_fifo #(
      .WIDTH(ADDR_W),
      .DEPTH(SAMPLE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_sample.valid && !queue_full),
      .i_data (sample_addr),
      .o_full (queue_full),
      .i_pop  (queue_pop),
      .o_data (queue_addr),
      .o_empty(queue_empty),
      .o_count(queue_count)
  );

  // ---- Clear walk ----
  logic              clearing_r;
  logic [ADDR_W-1:0] clear_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r   <= 1'b1;
      clear_addr_r <= '0;
    end else if (i_clear) begin
      clearing_r   <= 1'b1;
      clear_addr_r <= '0;
    end else if (clearing_r) begin
      clear_addr_r <= clear_addr_r + 1'b1;
      if (clear_addr_r == ADDR_W'(DEPTH - 1)) begin
        clearing_r <= 1'b0;
      end
    end
  end

  // ---- Read-modify-write ----
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic              update_r;
  logic [ADDR_W-1:0] update_addr_r;
  logic              last_wr_r;
  logic [ADDR_W-1:0] last_addr_r;
  logic [ WIDTH-1:0] last_data_r;
  logic [ WIDTH-1:0] ram_data;
  logic [ WIDTH-1:0] current;
  logic [ WIDTH-1:0] incremented;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;

  assign queue_pop   = !queue_empty && !i_apb_read && !clearing_r;
  assign rd_en       = i_apb_read || queue_pop;
  assign rd_addr     = i_apb_read ? i_apb_addr : queue_addr;

  // Forward the value written last cycle, which the RAM read missed
  assign current     = (last_wr_r && (last_addr_r == update_addr_r)) ? last_data_r : ram_data;
  assign incremented = (&current) ? current : current + 1'b1;

  always_comb begin
    wr_en   = 1'b0;
    wr_addr = update_addr_r;
    wr_data = incremented;
    if (clearing_r) begin
      wr_en   = 1'b1;
      wr_addr = clear_addr_r;
      wr_data = '0;
    end else if (update_r) begin
      wr_en = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_r      <= 1'b0;
      update_addr_r <= '0;
      last_wr_r     <= 1'b0;
      last_addr_r   <= '0;
      last_data_r   <= '0;
    end else begin
      update_r      <= queue_pop;
      update_addr_r <= queue_addr;
      last_wr_r     <= wr_en;
      last_addr_r   <= wr_addr;
      last_data_r   <= wr_data;
    end
  end

  epm_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(ram_data)
  );

  assign o_apb_data = ram_data;

  // ---- Assertions ----
`ifndef SYNTHESIS
  a_no_update_while_clearing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clearing_r |-> !queue_pop)
  else $error("epm_hist: sample update during the clear walk");

  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(queue_count) <= SAMPLE_DEPTH)
  else $error("epm_hist: sample queue count out of range");
`endif

endmodule
