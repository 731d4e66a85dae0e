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

  // ---- Sample register ----
  logic              sample_valid_r;
  logic [ADDR_W-1:0] sample_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_valid_r <= 1'b0;
    end else begin
      sample_valid_r <= i_sample.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sample.valid) begin
      sample_addr_r <= sample_addr;
    end
  end

  // ---- Line layout ----
  // Two bins share one RAM line and every write covers the whole line. A
  // narrower RAM would be folded by the wrapper onto a bit-masked macro, whose
  // 32 mask pins per bin hang unbuffered on the write address before layout.
  localparam int LINE_W = 2 * WIDTH;
  localparam int LINES = DEPTH / 2;
  localparam int LINE_ADDR_W = ADDR_W - 1;

  // ---- Clear walk ----
  logic                   clearing_r;
  logic [LINE_ADDR_W-1:0] clear_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r   <= 1'b1;
      clear_line_r <= '0;
    end else if (i_clear) begin
      clearing_r   <= 1'b1;
      clear_line_r <= '0;
    end else if (clearing_r) begin
      clear_line_r <= clear_line_r + 1'b1;
      if (clear_line_r == LINE_ADDR_W'(LINES - 1)) begin
        clearing_r <= 1'b0;
      end
    end
  end

  // ---- Read-modify-write ----
  logic                   sample_read;
  logic                   apb_half_r;
  logic                   update_r;
  logic [LINE_ADDR_W-1:0] update_addr_r;
  logic                   update_half_r;
  logic                   last_wr_r;
  logic [LINE_ADDR_W-1:0] last_addr_r;
  logic [     LINE_W-1:0] last_data_r;
  logic [     LINE_W-1:0] ram_data;
  logic [     LINE_W-1:0] apb_line;
  logic [     LINE_W-1:0] current;
  logic [      WIDTH-1:0] current_bin;
  logic [      WIDTH-1:0] incremented;
  logic                   wr_en;
  logic [LINE_ADDR_W-1:0] wr_addr;
  logic [     LINE_W-1:0] wr_data;

  // Samples are dropped during the clear walk, so that none from before the
  // clear is counted after it.
  assign sample_read = sample_valid_r && !clearing_r;

  // Forward the line written last cycle, which the RAM read missed
  assign current     = (last_wr_r && (last_addr_r == update_addr_r)) ? last_data_r : ram_data;
  assign current_bin = update_half_r ? current[LINE_W-1:WIDTH] : current[WIDTH-1:0];
  assign incremented = (&current_bin) ? current_bin : current_bin + 1'b1;

  always_comb begin
    wr_en   = 1'b0;
    wr_addr = update_addr_r;
    wr_data = current;
    if (update_half_r) begin
      wr_data[LINE_W-1:WIDTH] = incremented;
    end else begin
      wr_data[WIDTH-1:0] = incremented;
    end
    if (clearing_r) begin
      wr_en   = 1'b1;
      wr_addr = clear_line_r;
      wr_data = '0;
    end else if (update_r) begin
      wr_en = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_half_r    <= 1'b0;
      update_r      <= 1'b0;
      update_addr_r <= '0;
      update_half_r <= 1'b0;
      last_wr_r     <= 1'b0;
      last_addr_r   <= '0;
      last_data_r   <= '0;
    end else begin
      if (i_apb_read) begin
        apb_half_r <= i_apb_addr[0];
      end
      update_r      <= sample_read;
      update_addr_r <= sample_addr_r[ADDR_W-1:1];
      update_half_r <= sample_addr_r[0];
      last_wr_r     <= wr_en;
      last_addr_r   <= wr_addr;
      last_data_r   <= wr_data;
    end
  end

  // ---- Bin RAMs ----
  // Two copies take every write, one read by the updates and one by APB, so
  // that an APB read never takes a cycle from a lane that sends a sample
  // every cycle.
  epm_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(LINES)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_rd_en  (sample_read),
      .i_rd_addr(sample_addr_r[ADDR_W-1:1]),
      .o_rd_data(ram_data)
  );

  epm_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(LINES)
  ) u_apb_ram (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_rd_en  (i_apb_read),
      .i_rd_addr(i_apb_addr[ADDR_W-1:1]),
      .o_rd_data(apb_line)
  );

  // The RAM output holds between reads, and so does the half select
  assign o_apb_data = apb_half_r ? apb_line[LINE_W-1:WIDTH] : apb_line[WIDTH-1:0];

  // ---- Assertions ----
`ifndef SYNTHESIS
  a_no_update_while_clearing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clearing_r |-> !sample_read)
  else $error("epm_hist: sample update during the clear walk");

  a_sample_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sample_valid_r && !clearing_r |=> update_r && wr_en && (clearing_r || wr_addr == update_addr_r))
  else $error("epm_hist: sample outside a clear not written back");
`endif

endmodule
