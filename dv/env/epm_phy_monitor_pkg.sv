// ============================================================================
// epm_phy_monitor_pkg.sv  PHY command and read-beat monitor
// ============================================================================

package epm_phy_monitor_pkg;

  import epm_pkg::*;
  import epm_tb_pkg::*;

  class epm_phy_event;
    int           sc;
    epm_phy_cmd_t cmd;
    realtime      at;
  endclass

  class epm_phy_monitor;
    virtual epm_phy_mon_if vif;

    // Commands and burst starts are kept only while recording
    bit                    recording;
    int                    record_sc;
    epm_phy_event          events    [$];
    realtime               bursts    [SUBCHANNELS][$];

    longint unsigned       cycles;
    longint unsigned       reads     [SUBCHANNELS];
    longint unsigned       writes    [SUBCHANNELS];
    longint unsigned       refreshes [SUBCHANNELS];
    int                    beat_count[SUBCHANNELS];

    // Last cycle with a RD or a write beat of nonzero data. Zero writes of
    // the background clear run for milliseconds, so they do not count.
    longint unsigned       last_access;

    function new(input virtual epm_phy_mon_if vif);
      this.vif  = vif;
      recording = 1'b0;
      record_sc = 0;
      cycles    = 0;
      last_access = 0;
      foreach (reads[sc]) begin
        reads[sc]      = 0;
        writes[sc]     = 0;
        refreshes[sc]  = 0;
        beat_count[sc] = 0;
      end
    endfunction

    function void clear_records();
      events.delete();
      foreach (bursts[sc]) bursts[sc].delete();
    endfunction

    // The interface is sampled one cycle after the PHY register launched it,
    // so slot k sits a quarter cycle per slot after the previous edge.
    task run();
      realtime      launch;
      epm_phy_cmd_t cmd;
      epm_phy_event event_record;
      forever begin
        @(vif.cb);
        cycles++;
        launch = $realtime - CORE_PERIOD_PS;
        for (int sc = 0; sc < SUBCHANNELS; sc++) begin
          for (int slot = 0; slot < SLOTS; slot++) begin
            cmd = vif.cb.cmd[sc][slot];
            if (cmd.cmd == CMD_NOP) continue;
            if (cmd.cmd == CMD_RD) begin
              reads[sc]++;
              last_access = cycles;
            end
            if (cmd.cmd == CMD_WR) writes[sc]++;
            if (cmd.cmd == CMD_REFAB || cmd.cmd == CMD_REFSB) refreshes[sc]++;
            if (recording && sc == record_sc) begin
              event_record     = new();
              event_record.sc  = sc;
              event_record.cmd = cmd;
              event_record.at  = launch + slot * CORE_PERIOD_PS / SLOTS;
              events.push_back(event_record);
            end
          end
          for (int beat = 0; beat < BEATS_PER_CYCLE; beat++) begin
            if (vif.cb.wrdata_en[sc][beat] === 1'b1 && vif.cb.wrdata[sc][beat] != '0) begin
              last_access = cycles;
            end
          end
          for (int beat = 0; beat < BEATS_PER_CYCLE; beat++) begin
            if (vif.cb.rddata_valid[sc][beat] !== 1'b1) continue;
            if (recording && sc == record_sc && beat_count[sc] % BURST_BEATS == 0) begin
              bursts[sc].push_back(launch + beat * CORE_PERIOD_PS / BEATS_PER_CYCLE);
            end
            beat_count[sc]++;
          end
        end
      end
    endtask

    function longint unsigned idle_cycles();
      return cycles - last_access;
    endfunction

    // First command of a kind to a bank after a time
    function epm_phy_event find(input int sc, input epm_cmd_e kind, input epm_dram_addr_t dram,
                                input realtime after);
      foreach (events[index]) begin
        if (events[index].sc == sc && events[index].cmd.cmd == kind && events[index].at >= after &&
            events[index].cmd.rank == dram.rank && events[index].cmd.bg == dram.bg &&
            events[index].cmd.bank == dram.bank) begin
          return events[index];
        end
      end
      return null;
    endfunction

    function realtime first_burst(input int sc, input realtime after);
      foreach (bursts[sc][index]) if (bursts[sc][index] >= after) return bursts[sc][index];
      return NEVER;
    endfunction

    function int count_between(input int sc, input epm_cmd_e kind, input realtime first,
                               input realtime last);
      int count = 0;
      foreach (events[index]) begin
        if (events[index].sc == sc && events[index].cmd.cmd == kind &&
            events[index].at >= first && events[index].at <= last) begin
          count++;
        end
      end
      return count;
    endfunction
  endclass

endpackage
