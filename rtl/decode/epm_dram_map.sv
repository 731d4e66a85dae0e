// ============================================================================
// epm_dram_map.sv  Device line address to DRAM fields
// ============================================================================

module epm_dram_map
  import epm_pkg::*;
  import epm_decode_pkg::*;
(
    input  logic           [ DLINE_W-1:0] i_line,
    output logic           [    SC_W-1:0] o_sc,
    output epm_dram_addr_t                o_dram,
    output logic           [REGION_W-1:0] o_region
);

  // ---- Interleave and bank hash ----
  epm_dram_fields_t fields;

  assign fields   = epm_dram_fields(i_line);
  assign o_sc     = fields.sc;
  assign o_dram   = fields.dram;
  assign o_region = fields.region;

endmodule
