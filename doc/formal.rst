Formal checks of dbd_sch and dbd_out
====================================

We check the page and descriptor accounting, the record order, the exit of every codeword and the dispatch wait bound of ``dbd_sch``, and the record order and burst shape of ``dbd_out``, with SymbiYosys.
These are the properties that unit simulation reaches least often: two end events for one descriptor in one clock, a page freed in the clock another is taken, a backlogged VNO behind every other VNO at its quantum, a burst that meets a 4 KB boundary at the end of a ring.

Each unit has a formal wrapper in ``dv/formal`` that instantiates it, drives every input from a free value constrained by the handshake rules of its neighbours (the microarchitecture note), and checks immediate assertions, as the Yosys front end requires.
The same properties, written as concurrent SVA, are bound to the units in ``dv/checkers/dbd_sch_formal_sva.sv``, ``dbd_sch_release_sva.sv``, ``dbd_sch_leave_sva.sv``, ``dbd_out_formal_sva.sv`` and ``dbd_out_release_sva.sv`` and run in the unit testbenches. The release checkers and ``dbd_sch_leave_sva.sv`` also run in the top-level tests.

Running
-------

``make formal`` runs every task of every ``dv/formal/*.sby`` file, two at a time, and writes the logs and ``summary.txt`` to ``build/formal``.
The target fails unless every task ends as its file expects. A counterexample, a timeout (1,800 s per task), an unreached cover or a tool error all fail it.
A reach task (``wait_reach``, ``order_reach``, ``leave_reach``) is a bounded check that is expected to fail: its counterexample is the trace that shows its proof task reaching the case named below, and the task fails if that check holds.
The times below are from a run on the revision of commit ``3c3ec6e``, which passed its ten tasks in 648 s with two jobs on a machine shared with other builds.
``wait_reach`` was added after that run (commit ``b81d87f``), and the out record wrapper has changed since.
The times of later runs are in Results, sections CI run and CI time.
The leave task became a k-induction after these runs. Its time below is from a run of that task alone (``sby -f dv/formal/dbd_sch_leave.sby leave``) on the shared machine.

.. list-table::
   :header-rows: 1

   * - Task
     - Checks
     - Engine
     - Depth
     - Result
     - Time
   * - ``dbd_sch pages``
     - pages, quota, free count, descriptors
     - abc bmc3
     - 14 clocks
     - pass
     - 290 s
   * - ``dbd_sch progress``
     - dispatch rules
     - abc bmc3
     - 32 clocks
     - pass
     - 114 s
   * - ``dbd_sch reach``
     - covers of the paths the checks rely on
     - smtbmc yices
     - 14 clocks
     - pass
     - 134 s
   * - ``dbd_sch_wait wait``
     - dispatch wait bound, 2 VNOs
     - smtbmc yices, k-induction
     - k = 36
     - pass
     - 37 s
   * - ``dbd_sch_wait wait_reach``
     - the watched VNO waiting while the decoder serves the other VNO
     - abc bmc3
     - 36 clocks
     - reached at step 7
     - 2 s
   * - ``dbd_sch_order order``
     - record order, 2 VNOs, 8 descriptors
     - smtbmc yices, k-induction
     - k = 4
     - pass
     - 158 s
   * - ``dbd_sch_order order_reach``
     - two records for each VNO
     - abc bmc3
     - 34 clocks
     - reached at step 32
     - 5 s
   * - ``dbd_sch_leave leave``
     - exit of every codeword, pages, quota, 2 VNOs, 6 pages, 8 descriptors
     - smtbmc bitwuzla, k-induction
     - k = 2
     - pass
     - 89 s
   * - ``dbd_sch_leave leave_reach``
     - a codeword that leaves as a released record
     - abc bmc3
     - 17 clocks
     - reached at step 13
     - 4 s
   * - ``dbd_out records``
     - release order, producer index, records in flight, burst shape
     - abc bmc3
     - 20 clocks
     - pass
     - 83 s
   * - ``dbd_out reach``
     - covers of the paths the checks rely on
     - smtbmc yices
     - 24 clocks
     - pass
     - 308 s

The record task was run at 24 clocks first. After the statistics inputs of dbd_out were registered it ran past 30 minutes at that depth, so it now stops at 20 clocks, which is short of the first release.

The tasks of ``dbd_sch.sby`` and ``dbd_out.sby`` check the units at full size (85 pages, 128 descriptors, 8 VNOs), to the depth that fits in a few minutes on two cores.

Reduced sizes
-------------

The units have no size parameters. ``dbd_sch`` and ``dbd_out`` take the VNO count, the VNO index width, the page count and the descriptor count from ``DBD_NVNO``, ``DBD_VNO_W``, ``DBD_NPAGE`` and ``DBD_NDESC`` in ``dbd_defs.vh``.
The wait, order and leave tasks therefore read a copy of that file in which ``dv/formal/small_defs.sh`` changes only those four values, so the RTL is the shipped RTL built at a smaller size: 2 VNOs, 6 pages and 8 descriptors.
The VNO count must stay a power of two, because the round pointer and the release and builder pointers wrap at the width of the VNO index.

At these sizes the three tasks take a sub-unit of ``dbd_sch`` each, with the rest of the unit replaced by free inputs under the rules of the scheduler note:

* ``wait``: ``dbd_sch_drr`` alone. Each FIFO is a free non-empty flag that stays set until it is popped, every quantum and cost C is a free constant with ``1 <= C <= 2`` and ``C <= quantum <= 2``, a codeword of VNO u decodes for 1 to C(u) clocks, the decoder takes every dispatch at once, out takes every record request at once and the page table port is free, the case the gap of the scheduler note is stated for.
* ``order``: ``dbd_sch_fifo`` and ``dbd_sch_drr``. The end of demapping is a free push of a descriptor not already held, every VNO is enabled and has ring room, the quantum is 4 and a decode reports 1 to 3 clocks.
* ``leave``: ``dbd_sch_adm`` with ``dbd_sch_port``. Admission requests, the end of demapping and the release by out are free events under the handshake rules, the quota is at most 4, the buffer port is idle and nothing is flushed from a FIFO.

We tried ``abc pdr`` on the full units (4 minutes on dbd_sch, 2 on dbd_out) and on the wait task, and it did not converge. Plain bounded runs of the whole of ``dbd_sch`` at the reduced size grow too hard past about 22 clocks, short of the 32 clocks that two records for each VNO need, which is why the unit is split.

Flow
----

* Memories are mapped to flops and undriven bits are made free before the netlist is optimized.
* An out-of-range part select gives x, which the optimizer may resolve to any value, so such an index is not checked here. The unit testbenches run with random x values.
* The front end ignores the ``anyconst`` attribute, so configuration values are free inputs held by an assumption from the clock after reset.
* The register block of ``dbd_out`` is replaced by ``dv/formal/dbd_out_regs_free.v``, whose outputs are free, and the APB port is idle. The wrapper constrains the ring fields through the unit's own wires.
* Wide data inputs (LLRs, metadata fields) are tied to zero because no check depends on them.

Environment
-----------

For ``dbd_sch``:

* ``hdr_adm_valid`` is held with stable VNO, code and long bit until ``sch_adm_ready``.
* dmp writes and ends only descriptors it was granted, ends each once with DONE or ABORT, and writes no word past the codeword (24 or 96) and none in or after the clock of its end.
* ldpc reports ``ldpc_done_valid`` only while it decodes the codeword it took, and touches the buffer only then. Its requests are held until granted.
* out releases only descriptors whose record request it took, once each, and reads pages below 85 and words below 24.
* Quotas, quanta and caps are constant. ``cfg_vno_en`` changes freely in the page task, so flushes are included.
* Admission requests come for VNOs 0 to 3, to keep the depth within reach.

In the progress task the buffer port is idle (no dmp, ldpc or out traffic), ``ldpc_dec_ready`` is high, every quantum is 2, a codeword takes 1 or 2 decoder clocks (C = 2), bursts come for VNOs 0 to 2 only and the enables are constant.

For ``dbd_out``:

* Ring base, size, stride, consumer index and the enables are constant. A ring has at most 2^14 entries, ends inside the 32-bit space and has a stride that holds the record (64 bytes plus ``sch_rec_bytes``).
* Record requests come for VNOs 0 and 1, with descriptors 0 to 7 not held by out, ``sch_rec_bytes`` a multiple of 8 up to 128 (16 payload beats) and a page below 85.
* ``sch_out_gnt`` comes only with ``out_rd_req`` and ``sch_out_rvalid`` follows ``READ_LATENCY`` clocks later, a localparam of the wrapper (3).
* A write response comes only for an ID with an address accepted and not yet answered. Ready signals and response codes are free.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Unit
     - Property
     - Engine, depth
     - Result
     - Left out
   * - dbd_sch
     - A page is taken only while free (``a_take_free``), freed only while taken (``a_free_taken``), and never taken and freed in the same clock (``a_take_free_apart``).
     - bmc3, 14
     - pass
     - VNOs 0 to 3
   * - dbd_sch
     - ``used(v) <= quota(v)`` for every VNO in every clock (``a_quota``).
     - bmc3, 14
     - pass
     - quota constant
   * - dbd_sch
     - The free count plus the pages granted and not yet taken equals the free pages, and the sum of ``used(v)`` equals the taken pages plus those granted (``a_free_count``, ``a_used_sum``). The taken pages are counted from the bitmap updates, which with the three page checks equals the ones of the bitmap. The testbench checker counts the bitmap directly.
     - bmc3, 14
     - pass
     - VNOs 0 to 3
   * - dbd_sch
     - A descriptor is taken only while free, and an answer never names a descriptor that dmp, the decoder or out still holds (``a_desc_unused``, ``a_answer_unused``).
     - bmc3, 14
     - pass
     - VNOs 0 to 3
   * - dbd_sch
     - Every end (refusal, abort, flush on DONE, flush at ``ldpc_done``, FIFO flush, release) hits a live descriptor that has not ended since it was taken, two ends in one clock name different descriptors, only ended descriptors are pending, and a descriptor is released only after its end (``a_end_once``, ``a_end_live``, ``a_end_apart``, ``a_pend_ended``, ``a_release_ended``).
     - bmc3, 14
     - pass
     - a release by out needs about 15 clocks, so the proof covers refusals, aborts and flushes but no release; that every admitted descriptor does end is left to the neighbours
   * - dbd_sch
     - With quantum >= C: a visit that begins on an eligible VNO dispatches in that clock (``a_fresh_dispatch``), a VNO that is not eligible is left in one clock (``a_leave_moves``), and no deficit reaches -C (``a_deficit_floor``).
     - bmc3, 32
     - pass
     - idle buffer port, quantum 2, C = 2, VNOs 0 to 2, the end-to-end wait itself
   * - dbd_sch
     - While a VNO stays eligible and is not dispatched, the decoder clocks of the other VNOs stay within the sum over them of ``quantum(u) + C(u)`` (``a_wait_decoder``), and its wait in clocks stays within ``(sum + C(v)) x 7 + NV + 6``, every decoder clock carrying at most one codeword and its 6-clock gap and every VNO being examined at most once without a dispatch (``a_wait_clocks``). Every deficit stays in ``(-C(u), quantum(u)]`` and only the VNO in its visit holds a positive one (``a_deficit_range``, ``a_deficit_visit``).
     - k-induction, k = 36
     - pass
     - 2 VNOs, quantum at most 2, C at most 2
   * - dbd_sch
     - A dispatch takes the oldest demapped codeword of its VNO (``a_pop_head``, ``a_dispatch_vno``, ``a_dispatch_desc``), and a record request names the codeword dispatched last with its VNO (``a_rec_order``, ``a_rec_vno``), so the records of a VNO leave in demapping order. The invariants ``i_*`` tie the linked lists to the demapping order and the scheduler state to the codeword in dispatch, and are proved with them.
     - k-induction, k = 4
     - pass
     - 2 VNOs, 8 descriptors, no flush (the flushes are in the page task)
   * - dbd_sch
     - Every admitted codeword leaves once: its code release comes once, after its answer (``a_leave_open``), for a record released by out with no event (``a_leave_record``) or with the one drop event of its reason and VNO (``a_leave_drop``), and no event comes without a code release (``a_evt_leaves``). A VNO holds no more pages than its open codewords need, none once they have all left (``a_pages_open``), and never more than its quota (``a_quota``). The invariants ``i_*`` are proved with them and are described under Exit proof.
     - k-induction, k = 2
     - pass
     - 2 VNOs, 6 pages, 8 descriptors, quota at most 4, constant enables and quotas, no FIFO flush
   * - dbd_out
     - The producer index moves by exactly one, only in the clock after a release with every response good (``a_prod_step``). A good release names the oldest started record of its VNO (``a_good_oldest``), every burst of that record has its response (``a_good_answered``), and no error response of that ID came since the ring last restarted (``a_good_no_error``).
     - bmc3, 20
     - pass
     - VNOs 0 and 1, descriptors 0 to 7, short records; the first release needs 23 clocks, so within the depth no record is released and these properties are checked only in simulation
   * - dbd_out
     - At most 2 records are started and not released per VNO, and a record never starts on a VNO that has 2 (``a_two_records``, ``a_start_room``).
     - bmc3, 20
     - pass
     - as above
   * - dbd_out
     - Every AW burst has at most 16 beats, does not cross a 4 KB boundary and lies inside the ring of its ID (``a_burst_len``, ``a_burst_4k``, ``a_burst_ring``).
     - bmc3, 20
     - pass
     - the first records of a ring only, so neither the ring end nor a 16-beat burst is reached

Dispatch bound
--------------

The wait task proves the bound of the scheduler note directly, by k-induction at 2 VNOs, in decoder clocks and in clocks.
The watched VNO is a free constant, and its wait restarts whenever it stops being eligible or is dispatched.
The induction needs the deficit range and the agreement of the scheduler state with the decoder as further checks. With them it closes at k = 36, below the clock bound of up to 50 clocks.
With more VNOs the clock bound grows past 100 clocks, which the induction depth would have to exceed, so the task keeps 2 VNOs. The per-step rules of the progress task cover the round over 8 VNOs at full size.

To show that the rules can fail, we ran the progress task once with quantum 1 and C = 3. ``a_fresh_dispatch`` failed at step 26, on the second visit of a VNO whose first codeword had left its deficit negative.

Exit proof
----------

The leave task proves the exit of every codeword by k-induction at k = 2, so it holds for any number of records, not only the first one.
The wrapper gives each request a tag {VNO, request number} in its code field, and the induction rests on these invariants:

* Every busy descriptor is in exactly one phase: allocating, answered, with dmp, with out, pending or in the free engine (``i_phase``, ``i_phase_apart``). A refusal is pending with the quota reason from its answer on (``i_deny``).
* A busy descriptor holds the tag of one open codeword, with the VNO and length of its request, and no two busy descriptors, the request in the check state or the code release on the port share a tag (``i_tag``, ``i_tag_request``, ``i_tag_answered``, ``i_tag_apart``, ``i_tag_check``, ``i_tag_left``, ``i_request``, ``i_request_left``).
* The end reason held by the pending bit or the free engine agrees with how the codeword must leave (``i_tag_record``, ``i_tag_released``, ``i_tag_drop``).
* ``used(v)`` equals the pages its descriptors still hold, which is the full count from the grant until the free engine starts, none for a refusal, and the pages not yet cleared in the free engine (``i_used``). The pages of the open codewords of a VNO equal those of its busy descriptors plus the request in the check state and the code release on the port (``i_open_pages``).
* The admission and free states are legal, the registered picks name a free descriptor and a pending one, and the free engine holds the VNO and page count of its descriptor, with the clear of a page one clock behind its read (``i_adm_state``, ``i_adm_ready``, ``i_answer_idle``, ``i_alloc``, ``i_answer``, ``i_desc_pick``, ``i_pend_pick``, ``i_free_state``, ``i_free``, ``i_free_end``, ``i_free_clear``).

The page bitmap, the free count and the page table are left out, because no exit property depends on which page is taken. They are proved in the page task.
With yices the induction step at k = 4 gave no answer in 10 minutes, so the task uses bitwuzla, which proves k = 2 in 89 s.
To check that the proof can fail, we ran it once with ``a_leave_drop`` expecting the quota event for every drop, and the induction step failed at once.

``dbd_sch_leave_sva.sv`` checks the same invariants at full size in the unit and top-level tests, with two changes.
At full size the code field is a code directory index shared by many codewords, not a unique tag, so the tag invariants are checked per descriptor instead: a busy descriptor holds the VNO, code and length of the request it answered and the end reason of its last end event.
``i_open_pages`` has no concurrent version for the same reason. Its bound is checked by ``a_pages_open`` of ``dbd_sch_release_sva.sv``, which counts the pages per descriptor.

Reach
-----

The cover tasks show that the bounded proofs reach the paths they are meant to check.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cover
     - Reached at
   * - dbd_sch
     - refusal, FIFO flush, page freed, long grant, decoder done
     - steps 5, 8, 9, 9, 13
   * - dbd_out
     - record taken, record started, burst address, burst ending on a 4 KB boundary, good release, release with bus error, two records started
     - steps 3, 8, 20, 20, 23, 23, 23

The cover engine searches on from the last step reached, so these steps are upper bounds.

A record request and a release by out are not reached in the page task within 14 clocks. The wait reach shows the watched VNO waiting while the decoder serves the other VNO at step 7, so the wait bounds are not met only because the assumptions leave no wait; an assumption that kept the watched VNO from ever being eligible makes the wait task pass and the reach task fail. The order reach shows two records for each VNO at step 32, and the leave reach a codeword leaving as a released record at step 13.

The release by ``dbd_out`` is still checked in simulation only. At 2 VNOs and 8 descriptors, with records of 8 metadata beats, the first good release comes at step 24, and a bounded run of ``dbd_out`` spent more than 15 minutes on clock 25.

Testbench checkers
------------------

The concurrent versions in ``dv/checkers`` check the same properties in every unit test with two changes, because the testbenches reconfigure the VNOs between tests.
The quota check exempts a VNO whose quota was written below the pages it holds, until it is back within the quota.
The dispatch rules are taken against the largest ``ldpc_done_clocks`` seen so far, and ``a_fresh_dispatch`` applies only to a VNO whose quantum is at least that value.

``dbd_sch_release_sva.sv`` checks the order and exit properties on the ports of ``dbd_sch`` at full size, with the free engine's descriptor naming the codeword at its code release, and the wait bound in decoder clocks with C taken as the largest charge seen for each VNO. The wait check holds only while every quantum has covered its C since reset, because a deficit left from a smaller quantum can fall below -C.
``dbd_out_release_sva.sv`` checks on the ports of ``dbd_out`` and the ring state that a release names a held record, that a good release names the oldest held record of its VNO with every burst to its ring entry answered OKAY, that no good release follows a bad one before the ring runs again, and that the producer index advances by exactly one per good release.
``dbd_out_bresp_sva``, in ``dbd_out_sva.sv``, checks the AXI write port of ``dbd_out`` in every bench that holds it, so it judges the testbench subordinate as well as the block.
A burst is complete once its address and its last beat have both been taken, and addresses and last beats are paired in order because W beats carry no ID.
Per ID, BVALID needs a complete burst that has no response yet, so a response before the last beat or a second response to one burst fails (``a_b_owed``), and the responses taken never outnumber the complete bursts (``a_b_count``).
When the run ends, every complete burst must have its response and no address or last beat may wait for its partner. A reset clears these counts.
On the side of the block it checks the fixed AW fields and full write strobes, that the bursts waiting for responses belong to at most 2 records of one ID (a record starts with the first burst of a ring entry), and that an ID starts no more records than ``dbd_sch`` handed over for that VNO. EXOKAY is refused, because the block makes no exclusive access.

Left out
--------

* The release by ``dbd_out`` (good release oldest, producer index, no good release after a bad one) is proved only in the bounded record task, which stops short of the first release, and is checked in simulation by ``dbd_out_release_sva.sv``.
* The exit proof holds at 2 VNOs, 6 pages and 8 descriptors, with constant enables and quotas and no FIFO flush. A flush on DONE of a disabled VNO is included, because the enables are free constants.
* Flushes are in the page task only, at full size and 14 clocks.
* The wait bound is proved at 2 VNOs. At 8 VNOs only its per-step rules are proved.
