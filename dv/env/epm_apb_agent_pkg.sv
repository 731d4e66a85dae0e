// ============================================================================
// epm_apb_agent_pkg.sv  APB master tasks for register access
// ============================================================================

package epm_apb_agent_pkg;

  import epm_reg_pkg::*;
  import epm_tb_pkg::*;

  class epm_apb_agent;
    virtual epm_apb_if vif;
    int                timeout_cycles;
    int                accesses;
    // Access-phase cycles of the last transfer, PREADY cycle included
    int                last_waits;

    function new(input virtual epm_apb_if vif);
      this.vif       = vif;
      timeout_cycles = 64;
      accesses       = 0;
      last_waits     = 0;
    endfunction

    // Bus idle, driven from the first clock edge
    task idle();
      vif.cb.psel    <= 1'b0;
      vif.cb.penable <= 1'b0;
      vif.cb.pwrite  <= 1'b0;
      vif.cb.paddr   <= '0;
      vif.cb.pwdata  <= '0;
    endtask

    // One transfer. The setup phase is driven at the current clock edge, so
    // a caller that has just synchronized to the clock gets no extra cycle.
    task transfer(input bit write, input epm_apb_addr_t addr, input logic [31:0] wdata,
                  output logic [31:0] rdata, output bit slverr);
      int waited;
      vif.cb.psel    <= 1'b1;
      vif.cb.penable <= 1'b0;
      vif.cb.pwrite  <= write;
      vif.cb.paddr   <= addr;
      vif.cb.pwdata  <= write ? wdata : 32'h0;
      @(vif.cb);
      vif.cb.penable <= 1'b1;
      waited = 0;
      do begin
        @(vif.cb);
        waited++;
        if (waited > timeout_cycles) begin
          $fatal(1, "APB %s 0x%04h: no PREADY within %0d cycles", write ? "write" : "read",
                 addr, timeout_cycles);
        end
      end while (vif.cb.pready !== 1'b1);
      last_waits = waited;
      rdata  = vif.cb.prdata;
      slverr = vif.cb.pslverr;
      vif.cb.psel    <= 1'b0;
      vif.cb.penable <= 1'b0;
      accesses++;
    endtask

    task write(input epm_apb_addr_t addr, input logic [31:0] data);
      logic [31:0] unused;
      bit          slverr;
      transfer(1'b1, addr, data, unused, slverr);
      if (slverr) epm_log::error($sformatf("APB write 0x%04h got PSLVERR", addr));
      @(vif.cb);
    endtask

    task read(input epm_apb_addr_t addr, output logic [31:0] data);
      bit slverr;
      transfer(1'b0, addr, 32'h0, data, slverr);
      if (slverr) epm_log::error($sformatf("APB read 0x%04h got PSLVERR", addr));
      if ($isunknown(data)) epm_log::error($sformatf("APB read 0x%04h returned X", addr));
      @(vif.cb);
    endtask

    task expect_read(input epm_apb_addr_t addr, input logic [31:0] mask,
                     input logic [31:0] expected, input string what);
      logic [31:0] data;
      read(addr, data);
      if ((data & mask) !== (expected & mask)) begin
        epm_log::error($sformatf("%s: 0x%04h read 0x%08h, expected 0x%08h under mask 0x%08h",
                                 what, addr, data, expected, mask));
      end
    endtask
  endclass

endpackage
