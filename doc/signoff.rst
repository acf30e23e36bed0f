Gate-level checks
=================

A release needs two checks on the synthesized netlist: the block must leave reset with every control output known when it starts from unknown state in Icarus, and it must pass one top-level test.
Both run on the netlist that ``make synth`` writes after electrical repair (``build/synth/<unit>/netlist_buffered.v``, which for ``top`` holds the whole block), with the SRAM macros as instances of our own models in ``dv/models``.
They run outside CI, because the whole block takes far longer than the CI budget.

Yosys splits every port of the netlist into single bits.
``scripts/gl_wrap.sh`` therefore renames the netlist top to ``<top>_netlist`` and writes a wrapper of the original name with the RTL's vector ports, so the testbenches connect to the netlist exactly as they do to the RTL.
The renamed copy and the wrapper are written to ``build/gl`` and never committed.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Simulator and models
     - Testbench
   * - ``make gl_reset``
     - Icarus Verilog 13, the PDK cell models (``sg13g2_stdcell.v``, ``sg13g2_udp.v``) and the SRAM models
     - ``dv/gl/tb_gl_reset.v``
   * - ``make gl_test``
     - Verilator, the behavioural cells of ``dv/gl/sg13g2_cells.v`` and the SRAM models
     - ``dv/top/tb_top.sv`` running ``one_carrier_qpsk``

``GL_NETLIST`` sets the netlist (default ``build/synth/top/netlist_buffered.v``).
``GL_UNIT`` selects what it holds. With ``top`` (the default) the whole block is the netlist. With a unit name (``GL_UNIT=out``) that unit's netlist from ``make synth`` takes the place of its RTL inside the RTL top, which lets us run both flows on a netlist that fits the machine.
A missing netlist, a build error, a crash or a missing PASS line fails the target.

With ``GL_BUFFERS=0`` the scripts first remove every buffer with the OpenROAD ``remove_buffers`` command (``syn/unbuffer.tcl``) and simulate what is left.
A buffer passes 0, 1 and X unchanged in a zero-delay run, so both checks mean the same on the smaller netlist, and buffers are about half of the cells of the larger units.
With ``top`` the block is then the top-level netlist of ``make synth`` linked to every unit netlist, each without its buffers, so the port buffers that the block run adds are left out too.
The netlists without buffers are kept in ``build/gl/unbuffered`` and made again only when the netlist they come from is newer.
Both scripts limit their memory to 16 GB (``GL_MEM_GB``), so a netlist that is too large fails its build instead of starving other jobs.

Reset from unknown state
------------------------

Neither the PDK cells and their UDPs nor the SRAM models have an initial value, and the RTL of a mixed run has none either, so every flop and memory word starts as X.
The cells' specify blocks are ignored, and Icarus then ties the delayed nets of the timing checks straight to the cell pins.
The testbench holds ``rst_n`` low from time zero for 8 clocks with every input at an idle value, releases it, and samples the outputs at every falling clock edge:

.. list-table::
   :header-rows: 1

   * - When
     - Outputs
     - Expected
   * - in reset
     - ``pready``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``
     - 0
   * - first 2 clocks after release
     - ``pready``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``
     - 0
   * - in reset and 64 clocks after release
     - ``pready``, ``pslverr``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``, ``irq``
     - 0 or 1
   * - 64 clocks after release
     - ``m_axi_awsize``, ``m_axi_awburst``, ``m_axi_awlock``, ``m_axi_awcache``, ``m_axi_awprot``
     - 3, INCR, 0, 4'b0010, 3'b000
   * - then
     - an APB read of ``ID``
     - completes within 64 clocks, no PSLVERR, ``32'h4442_4d01``

Address, data, ID, length, last and ``prdata`` are qualified by a valid or by ``pready`` and are not checked for X.
The SRAM models report an unknown address or control pin on an enabled macro as an error, which also fails the target.
We checked that the test can fail by adding an internal flop without reset to the checked outputs in a scratch run.

Top-level test
--------------

``make gl_test`` runs ``one_carrier_qpsk`` exactly as ``scripts/run_top.sh`` does: the model writes the stimulus and expected records on the scenario's fixed seed, and the testbench compares every record, counter and producer index.
Verilator handles the UDPs of the PDK models poorly, so ``dv/gl/sg13g2_cells.v`` gives each cell that synthesis may use its liberty function as a continuous assignment or a flop with asynchronous clear.
A cell type of the netlist that the file lacks fails the target before the build.
We compared every combinational cell of the file with the PDK model in Icarus over all its input values, and they agree.
The simulation is two-state and starts every flop from a random value, like the RTL tests.

The bound checkers of ``dv/checkers`` and the bus monitor look at signals inside the units, which a flat netlist does not have.
Every testbench file that binds a module into the netlist part is therefore left out, found by its ``bind`` statement.
With the whole block, ``dv/gl/dbd_gl_stubs.sv`` stands in for the top checker and the bus monitor.
The testbench's window accounting then compares the netlist's counters with the model's expected counters instead of with the windows on btp's bus, and a scenario that measures a target (it needs the decoder buses) fails at once.
With one unit as netlist, only the checkers bound into that unit are left out.
We ran ``one_carrier_qpsk`` once on the RTL top with the stand-ins in place of the real checker and monitor, and it passed with the same 325 checks.

The whole block does not fit in one Verilator build within the 9 GB that the shared machine can spare (see below), so with ``GL_UNIT=top`` the script builds it in parts:

* The netlist is split into one file per module. Each of the eleven unit netlists is verilated on its own into a library (``--lib-create``), and the testbench is then built with the top-level netlist and the generated wrappers of the libraries. This is what ``--hierarchical`` does inside Verilator, without its first step over the whole design.
* Every cell instance names one of 256 copies of its cell model, taken in turn. The copies have the text of ``dv/gl/sg13g2_cells.v`` under new names, so the cell functions are unchanged. Verilator's module inlining counts the instances of a module again for each instance, and with the 56,010 nand2 cells of ddc the build otherwise spent more than 15 minutes in that loop alone.
* The generated C++ is compiled with ``-O1``, and its start-up code with ``-O0``, to shorten the compile.
* The libraries are kept in ``build/gl/lib`` and made again only when their netlist, the cell models or the flags change.

We checked the library flow on a netlist of a few of the same cells. The library links into a testbench built with ``--binary --timing``, its flops start from the random state that ``+verilator+rand+reset+2`` and the seed select, and its outputs follow the cell functions.

What they do not check
----------------------

* Timing. Both runs have zero delay, without SDF, and the timing checks of the cells are off. Setup and hold are the job of ``make synth`` and ``make pnr``.
* X in traffic. Only the reset check is four-state, and it runs with idle inputs. The top-level test is two-state.
* More than one scenario, the bound assertions of the netlist part, and the target measurements.
* In a mixed run, the RTL part starts from X under RTL semantics, which can hide an X that gates would show.

Results
-------

On this revision the whole block passes both checks without its buffers: ``make gl_reset GL_BUFFERS=0`` and ``make gl_test GL_BUFFERS=0``, the latter with every record, counter and producer index of ``one_carrier_qpsk`` compared with the model (455 checks, the run 1,832 s after 3,817 s of library and testbench builds).
The unit rows of the table were run on the unit netlists of an earlier revision and were not run again on this one.
``make gl_test`` builds one Verilator library per unit, because a flat build of the whole block ran out of a 9 GB limit.
Memory is the peak resident size of the run, build times include the netlist wrapper and, for ``GL_BUFFERS=0``, not the buffer removal.

.. list-table::
   :header-rows: 1

   * - Run
     - Netlist
     - Result
     - Build
     - Run
     - Memory
   * - ``make gl_reset GL_UNIT=ddc``
     - ddc, 654,959 cells
     - pass
     - 608 s
     - 300 s
     - 5.6 GB
   * - ``make gl_reset GL_UNIT=mf``
     - mf, 298,576 cells
     - pass
     - 196 s
     - 95 s
     - 2.7 GB
   * - ``make gl_reset GL_UNIT=btp``
     - btp, 17,140 cells
     - pass
     - 47 s
     - 27 s
     - 0.3 GB
   * - ``make gl_reset GL_UNIT=det``
     - det, 400,014 cells
     - pass
     - 242 s
     - 103 s
     - 3.5 GB
   * - ``make gl_reset GL_UNIT=lre``
     - lre, 187,794 cells
     - pass
     - 199 s
     - 94 s
     - 1.7 GB
   * - ``make gl_reset GL_UNIT=hdr``
     - hdr, 22,203 cells
     - pass
     - 47 s
     - 22 s
     - 0.4 GB
   * - ``make gl_reset GL_UNIT=trk``
     - trk, 187,888 cells
     - pass
     - 99 s
     - 49 s
     - 1.7 GB
   * - ``make gl_reset GL_UNIT=dmp``
     - dmp, 147,975 cells
     - pass
     - 167 s
     - 93 s
     - 1.3 GB
   * - ``make gl_reset GL_UNIT=sch``
     - sch, 90,670 cells
     - pass
     - 108 s
     - 54 s
     - 0.9 GB
   * - ``make gl_reset GL_UNIT=ldpc``
     - ldpc, 154,987 cells
     - pass
     - 202 s
     - 107 s
     - 1.4 GB
   * - ``make gl_reset GL_UNIT=out``
     - out, 118,332 cells
     - pass
     - 129 s
     - 59 s
     - 1.1 GB
   * - ``make gl_reset GL_UNIT=hdr GL_BUFFERS=0``
     - hdr, 18,327 cells
     - pass
     - 60 s
     - 21 s
     - 0.3 GB
   * - ``scripts/gl_reset.sh`` on det without buffers
     - det, 184,910 cells
     - pass
     - about 400 s
     - 158 s
     - 2.1 GB
   * - ``make gl_reset GL_BUFFERS=0`` (whole block)
     - top, 1,098,340 cells without buffers (2,407,887 less the 1,309,547 removed)
     - pass
     - 214 s
     - 153 s
     - 12.0 GB
   * - ``make gl_test GL_UNIT=hdr``
     - hdr, 22,203 cells
     - pass, 455 checks, 8 AXI bursts
     - 2,330 s
     - 235 s
     - 0.8 GB
   * - ``make gl_test GL_UNIT=btp``
     - btp, 17,140 cells
     - pass, 455 checks, 8 AXI bursts
     - 2,390 s
     - 127 s
     - 0.7 GB
   * - ``make gl_test GL_BUFFERS=0 GL_JOBS=3`` (whole block)
     - top, 1,098,340 cells and 102 macros without buffers
     - pass, 455 checks, 8 AXI bursts
     - 3,817 s for the 11 libraries and the testbench (ddc 991 s), beside other runs
     - 1,832 s
     - 6.1 GB in the largest build process, 61 MB in the run

The unit netlists of the earlier revision were written by ``make synth`` there, and every unit has changed since.
The whole-block netlist is this revision's.

Memory and the whole block
--------------------------

Icarus needs about 8 KB per cell of a buffered netlist (ddc, det and mf, after the RTL part of about 0.3 GB), so the whole block of 2.41 million cells would need about 19 GB.
That is more than the 16 GB limit of the scripts and more than the machine had free while layouts ran.
The build (``ivl``) holds the peak, and the simulation needs about a third of it.

Buffers are 54% of the cells of the units (1,222,976 of 2,280,538, among them 355,590 of 654,959 in ddc and 215,101 of 400,014 in det).
Without buffers the det run took 2.1 GB instead of 3.5 GB, about 10 KB per remaining cell, and the block linked without buffers (``scripts/gl_unbuffer.sh top``) has 1,057,562 cells, so it is expected to need about 10.5 GB.
On this revision the block without buffers has 1,081,517 cells and its build peaked at 12.0 GB, so a limit of 11 GB is too small. The buffered block has not been run.

Verilator runs into the same limit on the block without buffers:

* A flat build (the whole netlist in one ``verilator --binary``) stopped on a failed allocation at 9.4 GB under ``GL_MEM_GB=9``, after 18 minutes on the loaded machine.
* With ``--hierarchical`` the first step reads and elaborates the whole design before it splits it. It grew at the same rate (6.8 GB after 8 minutes), so we stopped it.
* The build of the ddc library alone held 4.3 GB when we stopped it, which was after module inlining.

We also measured the PDK cell models against leaner cell libraries on a generated netlist of 50,000 cells (flops, nand2, inv, mux2 and a21oi):

* The PDK models need about 10 KB per cell to build and 3.6 KB to run.
* The same cells without specify blocks save 4%.
* One primitive or UDP per cell module, with the same functions and UDPs, saves 14% in the build and 24% in the run.
* Cells written in place as primitives or continuous assignments save 55%, but the build time of ``ivl`` then grows much faster than the netlist (6 s at 10,000 cells, 375 s at 50,000), which rules it out for the block.

A library of our own would have to be kept equal to the PDK models by hand and saves less than buffer removal, so we do not use one.
