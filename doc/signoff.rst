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

What they do not check
----------------------

* Timing. Both runs have zero delay, without SDF, and the timing checks of the cells are off. Setup and hold are the job of ``make synth`` and ``make pnr``.
* X in traffic. Only the reset check is four-state, and it runs with idle inputs. The top-level test is two-state.
* More than one scenario, the bound assertions of the netlist part, and the target measurements.
* In a mixed run, the RTL part starts from X under RTL semantics, which can hide an X that gates would show.

Results
-------

The whole-block netlist has not been run. Its synthesis did not finish on the development machine, so both targets fail on the default path with the missing netlist.
The runs below put one unit's netlist into the RTL top. The out unit drives every control output of the block.

.. list-table::
   :header-rows: 1

   * - Run
     - Netlist
     - Result
     - Build
     - Run
   * - ``make gl_reset GL_UNIT=hdr``
     - hdr, 21,138 cells
     - pass
     - 32 s
     - 12 s
   * - ``make gl_reset GL_UNIT=out``
     - out, 113,823 cells
     - pass
     - 80 s
     - 21 s
   * - ``make gl_test GL_UNIT=hdr``
     - hdr, 21,138 cells
     - pass, 325 checks, 8 AXI bursts
     - 719 s
     - 58 s
   * - ``make gl_test GL_UNIT=out``
     - out, 113,823 cells
     - pass, 325 checks, 8 AXI bursts
     - 3,099 s
     - 84 s

The cost grows quickly with the netlist.
Icarus took 1.1 GB to build the out run, about 10 KB per cell, so the whole block of about 2 million cells would need about 20 GB, more than the memory limit and close to all of the machine.
Verilator spent about 19 minutes translating the out run and 32 minutes compiling it, against under one minute and 11 minutes for hdr, so a whole-block build is expected to take many hours.
