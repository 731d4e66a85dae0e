.. ============================================================================
.. signoff.rst  Gate-level checks of the synthesized netlist
.. ============================================================================

=============================
Estepona-PMC Sign-off Checks
=============================

1 Gate-Level Check
==================

The direct build is synthesized by Yosys to a netlist of its generic cells at a
reduced size set, and three make targets check that netlist against the RTL and
from reset. All of them run outside CI and write to ``build/gate``.

1.1 Reduced Size Set
--------------------

The flat direct top at full size did not synthesize within 40 minutes and 8 GB,
so the gate-level check is taken at a reduced size set. Defining
``EPM_SIZE_REDUCED`` selects it in the design package, and every unit, the
testbench and the reference model take their sizes from there. The counts that
change are listed below.

.. table:: Counts of the reduced size set

   ================================================  =============  =============
   Count                                             Full size      Reduced
   ================================================  =============  =============
   Tags per host (tag field width)                   128 (7 bits)   32 (5 bits)
   Response buffer lines per port, direct            128            32
   Response buffer lines per port, switched          256            64
   Entries per tracker partition and per scheduler   32             8
   queue, each direction
   Tracker entries                                   256            64
   ================================================  =============  =============

The DRAM geometry, the address map and the register map do not change, so the
DDR5 model and the pool reference model run unchanged. For the same reason the
counts below keep their full values at the reduced size set.

* The ingress pool holds 32 requests per port, because the reset request
  credits of a host (8 latency-class and 24 bandwidth-class) fill it.
* The 512 extents and the 4,096 clear regions follow from the address map.
* The 16 histogram bins per host and the 16 entries of each firmware queue are
  part of the register map.
* The timing state of the 64 banks of every subchannel follows from the DRAM
  geometry.

Note that three rules of the specification act differently on an 8-entry queue.
The reset high watermark (24) is never reached and the low watermark (8) is
always met, so the bus enters write mode only when no read is queued, when a
write is aged or while a release drains, and leaves it at the next read. The
load hint keeps its tracker thresholds of 64 and 16 free entries (section 12.3
of the specification), so the tracker level is at least moderate whenever one
of the 64 entries is in use. With the reset reservations a subchannel holds at
most 4 bandwidth-class reads at a time.

1.2 Netlist
-----------

The synthesis reads the RTL through ``read_slang`` with ``EPM_RAM_MACROS``
defined, as the layout flow does, so every RAM over 4,096 bits is tiled onto the
register-file macros. The macros are black boxes in the netlist, and their
simulation models from ``syn/macros`` are compiled beside it. Only linear
passes run: ``proc``, constant folding, merging of identical cells, width
reduction, memory mapping and ``techmap``, without ABC. The netlist therefore
keeps redundant gates, which change no behaviour, and has more cells than a
mapped netlist would.

Every instance is kept as a module of its own, because the flat top at the
reduced sizes was killed for lack of memory in ``techmap``. The netlist is
therefore hierarchical, with no module shared between two instances, and holds
Yosys's internal gates (``$_AND_``, ``$_MUX_``, ``$_SDFF_PP0_`` and their kin)
as the continuous assignments and clocked blocks that ``write_verilog`` gives
for them. This form needs no cell library and can be read by Verilator and
Icarus.

The netlist measured by ``make gate-netlist`` is set out below.

.. table:: Netlist of the direct build at the reduced sizes

   ==========================  ==============================================
   Item                        Value
   ==========================  ==============================================
   Cells                       2,138,390 generic cells and register-file
                               macros
   Synthesis time              974 s on a machine shared with other builds
   Peak memory                 7,291 MB (Yosys's own figure)
   Netlist size                135 MB of Verilog
   ==========================  ==============================================

The largest parts of the netlist are given below, each summed over its
instances.

.. table:: Largest parts of the netlist

   ==============================  =========  ==========
   Module                          Instances  Cells
   ==============================  =========  ==========
   ``epm_bank_state``              256        589,056
   ``epm_sched_issue``             4          276,916
   ``epm_clear_engine``            1          156,180
   ``epm_phy_if``                  4          101,360
   ``epm_addr_decode``             4          100,852
   ``epm_sched_queue``             8          73,432
   ==============================  =========  ==========

1.3 Targets
-----------

Each target is described below.

.. table:: Gate-level targets

   ================  ==============================================================
   Target            Check
   ================  ==============================================================
   ``gate-netlist``  Writes the netlist and its cell statistics to ``build/gate``
                     and prints the synthesis time, peak memory and cell count.
   ``gate-control``  Runs the RTL control of ``gate-sim`` alone.
   ``gate-sim``      The top-level testbench is built around the netlist with
                     Verilator and runs one random traffic test (``+test=random``,
                     400 requests, seed 1101) with the pool reference model and
                     the DDR5 model checking. The same testbench is built around
                     the RTL at the reduced sizes as the control and runs the same
                     test first. The target passes only when both runs print
                     ``TEST PASSED``.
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
because the probe reads internal signals that a netlist no longer has. The probe
only prints statistics, so no check is lost. The host port cover points, which
see only the ports, are kept. The binds of the other cover points and of the
formal properties are left out of both builds for the same reason as the probe.

1.4 Results
-----------

The gate-level check has not passed. A netlist of the reduced direct top was
written, but neither simulator could build it within the memory of the shared
machine, so ``gate-sim`` and ``gate-reset`` have no result on it. Every run made
is listed below, oldest first.

.. table:: Gate-level runs

   ============================================  ==========================================================
   Run                                           Outcome
   ============================================  ==========================================================
   ``gate-netlist``, full size, stock ``synth``  Stopped by hand after 36 minutes, still in the full
                                                 optimization of the fine stage. Peak 3.3 GB.
   ``gate-netlist``, full size, linear passes    Killed by the kernel for lack of memory after 13 minutes
                                                 in ``techmap`` at 7.3 GB.
   ``gate-netlist``, reduced, flat               Killed by the kernel for lack of memory after 11 minutes
                                                 in ``techmap`` at 8.5 GB.
   ``gate-netlist``, reduced, one module per     Stopped by hand after 8.5 minutes in ``techmap`` at 8.4 GB
   instance, no width reduction                  and still growing.
   ``gate-netlist``, reduced, as in section 1.2  Netlist written, 2,138,390 cells, 974 s, 7.3 GB peak.
   ``gate-control``                              Passed. The RTL at the reduced sizes was built in 1,012 s
                                                 and ran the test in 25 s: 1,600 requests over the four
                                                 ports, 843 reads and 736 writes checked against the
                                                 reference model, 1,488 load hints checked, no DDR5 timing
                                                 violation in 46,542 cycles on any subchannel.
   ``gate-sim``, netlist build                   Stopped by hand after 5.5 minutes at 9.0 GB, still in
                                                 Verilator's elaboration, when the machine had no free
                                                 memory left.
   ``gate-reset``, first run                     Icarus's compiler was stopped by hand after 20 minutes
                                                 at 5.5 GB, before its output was written, because the
                                                 machine had 160 MB of free memory left.
   ``gate-reset``, second run                    Stopped by hand after 7 minutes of compiling at 6.1 GB,
                                                 when the machine had no free memory left.
   ============================================  ==========================================================

The control run shows long read latencies at the reduced sizes (bandwidth-class
reads 2,383 core cycles on average and at most 43,898). The cause was not
measured. The write watermarks of section 1.1 and the 4 bandwidth-class reads a
subchannel may hold are the likely reasons. The test checks data and order, not
latency, so this does not fail it, and no latency figure is taken at the
reduced sizes.

A netlist that the simulators can hold needs fewer cells. The timing state of
the 256 banks is over a quarter of them and is fixed by the DRAM geometry, so
the next step is a mapped netlist (ABC and the fine optimization, run one
module at a time) rather than smaller counts.
