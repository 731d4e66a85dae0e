// ============================================================================
// tb_epm_reg_header.sv  C register header against the RTL package
// ============================================================================

module tb_epm_reg_header;
  import epm_pkg::*;
  import epm_reg_pkg::*;

  import "DPI-C" function int header_value(input string name, output int unsigned value);

  int errors = 0;
  int checks = 0;

  task automatic compare(input string name, input int unsigned expected);
    int unsigned value;
    checks++;
    if (header_value(name, value) == 0) begin
      errors++;
      $error("tb_epm_reg_header: %s missing from the header table", name);
    end else if (value != expected) begin
      errors++;
      $error("tb_epm_reg_header: %s is %h in the header, %h in the package", name, value, expected);
    end
  endtask

  initial begin
    compare("ID", REG_ID);
    compare("ID_VALUE", EPM_ID_VALUE);
    compare("CTRL", REG_CTRL);
    compare("STATUS", REG_STATUS);
    compare("COMMIT", REG_COMMIT);
    compare("HOSTS", REG_HOSTS);
    compare("TIM0", REG_TIM0);
    compare("TIM1", REG_TIM1);
    compare("TIM2", REG_TIM2);
    compare("TIM3", REG_TIM3);
    compare("TIM4", REG_TIM4);
    compare("TIM5", REG_TIM5);
    compare("PHYLAT", REG_PHYLAT);
    compare("REFCTL", REG_REFCTL);
    compare("SCHED0", REG_SCHED0);
    compare("SCHED1", REG_SCHED1);
    compare("PAGE", REG_PAGE);
    compare("TEMP", REG_TEMP);
    compare("QOS_RSV", REG_QOS_RSV);
    compare("CLEAR_RATE", REG_CLEAR_RATE);
    compare("SCRUB_RATE", REG_SCRUB_RATE);
    compare("EXT_CMD", REG_EXT_CMD);
    compare("EXT_STATUS", REG_EXT_STATUS);
    compare("EXT_SEL", REG_EXT_SEL);
    compare("EXT_INFO", REG_EXT_INFO);
    compare("SCRUB_CTRL", REG_SCRUB_CTRL);
    compare("ERR_CE", REG_ERR_CE);
    compare("ERR_UE", REG_ERR_UE);
    compare("ERR_ACCESS", REG_ERR_ACCESS);
    compare("ERR_MALFORM", REG_ERR_MALFORM);
    compare("ERR_CLEAR", REG_ERR_CLEAR);
    compare("ERR_SCRUB", REG_ERR_SCRUB);
    compare("FIRST_INFO", REG_FIRST_INFO);
    compare("FIRST_RC", REG_FIRST_RC);
    compare("FIRST_HA_LO", REG_FIRST_HA_LO);
    compare("FIRST_HA_HI", REG_FIRST_HA_HI);
    compare("INT_STATUS", REG_INT_STATUS);
    compare("INT_MASK", REG_INT_MASK);
    compare("HIST_CTRL", REG_HIST_CTRL);
    compare("HIST_CLEAR", REG_HIST_CLEAR);
    compare("FWQ_DATA_1", REG_FWQ_BASE + FWQ_STRIDE + FWQ_DATA_OFS);
    compare("FWQ_PUSH_1", REG_FWQ_BASE + FWQ_STRIDE + FWQ_PUSH_OFS);
    compare("FWQ_STATUS_3", REG_FWQ_BASE + 3 * FWQ_STRIDE + FWQ_STATUS_OFS);
    compare("FWQ_DEPTH", FWQ_DEPTH);
    compare("RANGE_BASE_5_6", REG_RANGE_BASE + 5 * RANGE_HOST_STRIDE + 6 * RANGE_STRIDE);
    compare("RANGE_MAP_5_6",
            REG_RANGE_BASE + 5 * RANGE_HOST_STRIDE + 6 * RANGE_STRIDE + RANGE_MAP_OFS);
    compare("QOS_CTRL_7", REG_QOS_BASE + 7 * QOS_HOST_STRIDE + QOS_CTRL_OFS);
    compare("QOS_TOKEN_7", REG_QOS_BASE + 7 * QOS_HOST_STRIDE + QOS_TOKEN_OFS);
    compare("QOS_LIMIT_7", REG_QOS_BASE + 7 * QOS_HOST_STRIDE + QOS_LIMIT_OFS);
    compare("QOS_CREDIT_7", REG_QOS_BASE + 7 * QOS_HOST_STRIDE + QOS_CREDIT_OFS);
    compare("HIST_1_2_3", REG_HIST_BASE + HIST_LANE_STRIDE + 2 * HIST_HOST_STRIDE + 3 * 4);
    compare("INT_CE", 1 << IRQ_CE);
    compare("INT_UE", 1 << IRQ_UE);
    compare("INT_ACCESS", 1 << IRQ_ACCESS);
    compare("INT_MALFORM", 1 << IRQ_MALFORM);
    compare("INT_PROTOCOL", 1 << IRQ_PROTOCOL);
    compare("INT_EXTENT", 1 << IRQ_EXTENT);
    compare("INT_FWQ", 1 << IRQ_FWQ);
    compare("EXT_OP_ADD", EXTCMD_ADD);
    compare("EXT_OP_RELEASE", EXTCMD_RELEASE);
    compare("EXT_OP_REASSIGN", EXTCMD_REASSIGN);
    compare("EXT_RESULT_INVALID", EXTRES_INVALID);
    compare("EXT_RESULT_BUSY", EXTRES_BUSY);
    compare("EXT_RESULT_PENDING", EXTRES_PENDING);
    compare("FWQ_OP_WAIT", FW_WAIT);
    if (errors != 0) $fatal(1, "tb_epm_reg_header: %0d of %0d values differ", errors, checks);
    $display("tb_epm_reg_header: %0d values match", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
