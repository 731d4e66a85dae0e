// ============================================================================
// epm_phy_mon_if.sv  PHY command and read beats for monitoring
// ============================================================================

interface epm_phy_mon_if
  import epm_pkg::*;
(
    input logic i_clk
);

  epm_phy_slots_t [SUBCHANNELS-1:0]                      cmd;
  logic           [SUBCHANNELS-1:0][BEATS_PER_CYCLE-1:0] rddata_valid;
  epm_phy_beats_t [SUBCHANNELS-1:0]                      wrdata;
  logic           [SUBCHANNELS-1:0][BEATS_PER_CYCLE-1:0] wrdata_en;

  clocking cb @(posedge i_clk);
    default input #1step;
    input cmd, rddata_valid, wrdata, wrdata_en;
  endclocking

endinterface
