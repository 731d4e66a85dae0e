// ============================================================================
// epm_tb_top.svh  Core clock, PHY models and test start of both tops
// ============================================================================

  // ==========================================================================
  // Core clock
  // ==========================================================================

  logic core_clk;

  initial begin
    core_clk = 1'b0;
    forever #(CORE_PERIOD_PS / 2) core_clk = ~core_clk;
  end

  // ==========================================================================
  // Register and PHY monitors
  // ==========================================================================

  epm_apb_if apb (.i_clk(core_clk));

  epm_phy_mon_if phy_mon (.i_clk(core_clk));

  epm_phy_slots_t [SUBCHANNELS-1:0]                      phy_cmd;
  epm_phy_beats_t [SUBCHANNELS-1:0]                      phy_wrdata;
  logic           [SUBCHANNELS-1:0][BEATS_PER_CYCLE-1:0] phy_wrdata_en;
  logic           [SUBCHANNELS-1:0][BEATS_PER_CYCLE-1:0] phy_rden;
  epm_phy_beats_t [SUBCHANNELS-1:0]                      phy_rddata;
  logic           [SUBCHANNELS-1:0][BEATS_PER_CYCLE-1:0] phy_rddata_valid;

  assign phy_mon.cmd          = phy_cmd;
  assign phy_mon.rddata_valid = phy_rddata_valid;
  assign phy_mon.wrdata       = phy_wrdata;
  assign phy_mon.wrdata_en    = phy_wrdata_en;
