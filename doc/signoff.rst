.. ============================================================================
.. signoff.rst  Gate-level checks of the synthesized netlist
.. ============================================================================

=============================
Estepona-PMC Sign-off Checks
=============================

1 Gate-Level Check
==================

The direct build is synthesized by Yosys to one flat netlist of its generic
cells, and two make targets check that netlist. Both run outside CI, and both
need the netlist that ``make gate-netlist`` writes to ``build/gate``.

1.1 Netlist
-----------

The netlist is taken at full size, because the sizes of the block are constants
of the design package and the top has no parameter that reduces them. The
synthesis reads the RTL through ``read_slang`` with ``EPM_RAM_MACROS`` defined,
as the layout flow does, so every RAM over 4,096 bits is tiled onto the
register-file macros. The macros are black boxes in the netlist, and their
simulation models from ``syn/macros`` are compiled beside it. Yosys's stock
``synth`` script was stopped after 36 minutes on the flat top, still in the full
optimization of its fine stage, so the netlist is made by the linear passes only
(``proc``, memory mapping, ``techmap`` and constant folding) without ABC. It
therefore keeps redundant gates, which change no behaviour, and its cell count is
larger than that of a mapped netlist.

The netlist holds Yosys's internal gates (``$_AND_``, ``$_MUX_``, ``$_DFF_P_``
and their kin), written as the continuous assignments and clocked blocks that
``simcells.v`` gives for them. This form needs no cell library and is read by both
Verilator and Icarus, which is why the generic cells were chosen. Whether the
ASAP7 cell models simulate in both was not tried.

The netlist is set out below.

.. table:: Netlist of the direct build

   ==========================  ==============================================
   Item                        Value
   ==========================  ==============================================
   Build and sizes             Direct, full size: 4 host ports, 128 tags per
                               host, 256 tracker entries, 32 read and 32 write
                               entries per scheduler, 512 extents
   Cell library                Yosys generic cells, register-file macros as
                               black boxes
   Cells                       Not known, since no run has finished (section
                               1.3)
   ==========================  ==============================================

1.2 Targets
-----------

Each target is described below, with ``make gate-netlist`` that both depend on.

.. table:: Gate-level targets

   ================  ==============================================================
   Target            Check
   ================  ==============================================================
   ``gate-netlist``  Writes the netlist and its cell statistics to ``build/gate``.
   ``gate-control``  Runs the RTL control of ``gate-sim`` alone.
   ``gate-sim``      The top-level testbench is built around the netlist with
                     Verilator and runs one random traffic test (``+test=random``,
                     400 requests, seed 1101) with the pool reference model and
                     the DDR5 model checking. The same testbench is built around
                     the RTL as the control and runs the same test first. The
                     target passes only when both runs print ``TEST PASSED``.
   ``gate-reset``    Icarus runs the netlist with every flop and macro word at X.
                     Every reset is held for 24 core cycles, as at power-on in the
                     testbench, with valid inputs low and their data inputs at X.
                     For 200 core cycles after the core reset ends, each control
                     output must be 0 or 1 (``o_pready``, ``o_pslverr``,
                     ``o_irq``, ``o_req_credit_valid``, ``o_rsp_valid``,
                     ``o_port_ready``, the command field of every PHY slot,
                     ``o_phy_wrdata_en`` and ``o_phy_rden``). The target fails and
                     lists every output that was X. A netlist that sets an
                     initial value also fails it.
   ================  ==============================================================

Both testbench builds take an empty module in place of the testbench probe,
because the probe reads internal signals that a flat netlist no longer has. The
probe only prints statistics, so no check is lost. The binds of the cover points
and of the formal properties are left out of both builds for the same reason.

1.3 Results
-----------

The gate-level check has not passed, because no netlist of the full direct top
has been written on a machine shared with other builds. Both netlist runs below
were stopped before their output, so ``gate-sim`` and ``gate-reset`` have not run
on a netlist. Without a netlist both targets fail, as a check that cannot run
must. A reduced-size netlist needs the sizes of the block to become parameters of
the top.

.. table:: Gate-level runs

   ==========================================  ==========================================================
   Run                                         Outcome
   ==========================================  ==========================================================
   ``make gate-netlist``, stock ``synth``      Stopped by hand after 36 minutes, four minutes before the
                                               40-minute limit set for the run, still in the full
                                               optimization of the fine stage. Peak 3.3 GB.
   ``make gate-netlist``, linear passes        Killed by the kernel when the machine ran out of memory,
                                               after 13 minutes in ``techmap`` at 7.3 GB and still
                                               growing.
   ``make gate-control``                       Not run. It waited 29 minutes for a build slot on the
                                               shared machine and was withdrawn unstarted.
   ``make gate-sim``, netlist                  Not run, no netlist
   ``make gate-reset``                         Not run, no netlist
   ==========================================  ==========================================================
