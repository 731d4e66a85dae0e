// ============================================================================
// epm_cover_extent.sv  Test-plan cover points of the extent table
// ============================================================================

module epm_cover_extent
  import epm_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input epm_extent_t [EXTENTS-1:0] i_extents
);

  // ---- Extent states ----
  logic [3:0] state_seen;

  always_comb begin
    state_seen = '0;
    for (int extent = 0; extent < EXTENTS; extent++) begin
      state_seen[i_extents[extent].state] = 1'b1;
    end
  end

  c_ext_free :
  cover property (@(posedge i_clk) i_rst_n && state_seen[EXT_FREE]);
  c_ext_active :
  cover property (@(posedge i_clk) i_rst_n && state_seen[EXT_ACTIVE]);
  c_ext_draining :
  cover property (@(posedge i_clk) i_rst_n && state_seen[EXT_DRAINING]);
  c_ext_clearing :
  cover property (@(posedge i_clk) i_rst_n && state_seen[EXT_CLEARING]);

endmodule
