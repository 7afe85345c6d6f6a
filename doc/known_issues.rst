Known issues
============

This list holds every test that fails, every target that is not met, every feature that is not
built yet and every weakness found by reasoning, one line each with its reason. The test runner
reads the test names in the first table and reports those tests as known failures instead of
failing CI.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``top:mem_elem``
     - Strided, indexed and segment accesses are not built, so they are answered as illegal instructions.
   * - ``top:mem_fault``
     - Its later-element faults land on strided loads and stores, which are not built.
   * - ``top:axi_stress``
     - Its stream mixes in strided, indexed and segment accesses, which are not built. With its random initial state (seed 2) a queue assertion can also fire at the first clock edge (see the weaknesses below).
   * - ``top:corner``
     - The segment load split across a page is not built.
   * - ``top:random``
     - The random stream includes strided, indexed and segment accesses, which are not built.
   * - ``top:intr_latency``
     - The in-flight mix includes indexed loads and strided stores, which are not built. With its random initial state (seed 4) an assertion can also fire at the first clock edge (see the weaknesses below).
   * - ``top:fault_resume``
     - Its page faults land on strided and indexed accesses, which are not built.
   * - ``top:dr1``
     - The faulting long load of the DR-1 sequence is a ``vlse32.v``, which is not built.
   * - ``top:dr2``
     - The faulting instruction of the DR-2 sequence is a ``vlse32.v``, which is not built.
   * - ``top:dr9``
     - FP reductions are not built, so the DR-9 case and the random ``vfredusum`` and ``vfwredusum`` vectors are answered with cause 2.
   * - ``top:fred``
     - FP reductions are not built, so every vector is answered with cause 2.
   * - ``top:intr_fred``
     - FP reductions are not built, so no abort finds an ordered reduction in flight.
   * - ``unit:perm``
     - The testbench checks the six FP reductions (value, ``fflags``, restart after an abort) against the FP reduction model of the top-level testbench, and the permute unit still answers them as illegal instructions. With the FP reductions built, a reduction at ``vl`` 0 still reports NX in its done report (seen on a trial merge).
   * - ``unit:perm_abort``
     - Same as ``unit:perm``: its random draws include FP reductions, which the permute unit still answers as illegal instructions.
   * - ``top:short_stream``
     - Back-to-back one-EG mask logic instructions and slides each run at 0.408 EG per cycle (31 EGs over 76 cycles between the first and last completion reports), and the two interleaved at 0.738, against 1.0 (see the weakness below).
   * - ``top:dr10``
     - The element-path stores of the DR-10 sequence are not built.
   * - ``top:rev1``
     - The fault after the fault-only-first trim is taken on a strided load, which is not built.
   * - ``top:reset_mid``
     - The traffic before the reset includes strided and indexed accesses, which are not built.
   * - ``top:kernel_a``
     - Measures 13 cycles against the limit of 12 (see below).
   * - ``top:mem_seg_page``
     - Its segment accesses split across a page are on the element path, which is not built.
   * - ``top:mem_fof``
     - The unit-stride cases pass. The segment fault-only-first loads are on the element path, which is not built.
   * - ``top:mem_probe``
     - Its strided and indexed stores are not built, so no probe pass runs and the port checks find no faulting translation.
   * - ``top:mem_idx_resume``
     - Its indexed loads are not built.
   * - ``top:mem_axi_err``
     - The unit-stride bus error passes. The precise access faults are expected on strided, indexed and segment loads, which are not built.

Targets not met
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Best figure and reason
   * - Kernel A within 12 cycles of the load's last R beat (``top:kernel_a`` in ``make test``)
     - 13 cycles after two attempts (15 before the per-bank write buffers). The LSU announces each load EG one cycle after its data beat instead of in the beat's own cycle, and the ALU trails the multiplier by four cycles instead of two because of one read-bank conflict (five reads per EG against four banks) and one write-bank collision.
   * - 99% of 2,000 Spike replays (``make regress``)
     - Not run on the design yet. The 10 CI seeds of the implemented classes pass in ``make test``. The full set includes strided, indexed, segment and FP reduction classes, which are not built.
   * - 400 MHz on ASAP7 (``make synth``, ``make pnr``)
     - Not run. Only unit-level synthesis estimates exist (FMA lane, multiplier, ALU and divider lanes meet 2.5 ns without placement).

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Reason
   * - Strided, indexed and segment loads and stores (the LSU element path)
     - Not built yet. Such an instruction is answered with an illegal-instruction exception and ``tval`` 0, so it never hangs. ``unit:lsu`` expects that answer and checks its element-path reference only when built with ``ElemPath`` set, which must be made the default when the element path lands.
   * - FP reductions (``vfredusum``, ``vfredosum``, ``vfredmin``, ``vfredmax``, ``vfwredusum``, ``vfwredosum``)
     - Not built yet. They are answered with an illegal-instruction exception. The tree order they must follow is fixed in ``architecture.rst``, and ``dv/spike/bv_fred_tree.py`` implements it.
   * - Precise access fault on an AXI error of an uncommitted load
     - Needs the element path. Unit-stride reads are sent only once the instruction cannot fault, so their errors are always reported as bus errors. ``top:mem_axi_err`` checks both kinds.
   * - Coverage and formal targets
     - ``make coverage`` and ``make formal`` are not written yet, so the 90% line and branch target and the SymbiYosys proofs of the three invariants have not been run. The invariants exist as concurrent SVA in the modules and run in every Verilator test.
   * - ``make synth`` and ``make pnr``
     - Not written yet.

Mutation results
----------------

``make mutants`` runs the rows of ``dv/mutants/mutants.tsv``. Two survivors are waived as
equivalent after reading the logic, not by a tool proof (an ``eqy`` run on M03 compared internal
partitions and did not decide it).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Row
     - Status and reason
   * - M03 (``bv_decode``, default of ``long_op``)
     - Waived as equivalent. The default only reaches vset, CSR and illegal instructions, whose uop flag is cleared again and whose budget charge is zero.
   * - M20 (``bv_decode``, ``use_vd`` of a decode-only uop)
     - Waived as equivalent. Decode-only uops have empty EG ranges and go to no unit, so the flag is never read.
   * - M01 (removed)
     - It showed that ``signed_op`` was set for the signed compares but never read by them. The dead line was removed, so the row left the table and M31 was drawn in its place.
   * - M27 (``bv_lrob``, a reset condition)
     - Killed by ``unit:memif`` since it resets the memory interface with the LROB full, checks that the LROB then accepts 16-beat reads until less than one burst of its 64 slots is free while the LSU takes no beat (52 beats with the read of the first cycle), and that every accepted beat is delivered. The mutant delivered no beat at all, which the earlier test missed because random kills emptied the expected list while draining. The row runs in ``make mutants`` again.
   * - M19 (``bv_lsu``, ``st_adv`` of the store pointer)
     - Survives ``unit:lsu`` and is held back from CI. The copy drawn is the advance taken when a store finishes its last beat, and another branch advances the pointer one cycle later, so the fault only costs time. ``unit:lsu`` prints the rate of streams of 1, 2 and 4-EG unit-stride stores: 0.34, 0.50 and 0.67 EG per cycle on the design against 0.25, 0.41 and 0.58 with the fault. No target is stated for a stream of stores, so the rate is not checked and no test kills the row. Stores with nothing to send, a store passing a slow older load and 24 further seeds do not kill it either.
   * - M05 and M25 (removed)
     - Their lines are gone after later edits of ``bv_commit`` and ``bv_vrf``, so the rows left the table and M32 and M33 were drawn in their place. Both are killed.

Weaknesses found by reasoning
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Reason
   * - Aliased virtual pages
     - Load and store overlap is decided on virtual ranges, so two virtual pages mapped to one physical page are not ordered. ``interface.rst`` forbids such aliasing between vector accesses in flight.
   * - Short instructions in the mask and permute units
     - One scoreboard query per unit per cycle lets reads of one instruction and writes of another only take turns, so a stream of one-EG mask instructions runs at about two cycles per EG (``top:short_stream`` measures 0.408 EG per cycle for mask logic and for slides).
   * - Commit budget charge
     - A committed tag is charged all of its EGs until it completes, because commit sees no per-EG progress. This is safe for the interrupt bound but costs throughput.
   * - Random initial state at the first clock edge
     - With some random initial states (seeds 2, 4, 9 and 10 of ``top:smoke``) queue and commit assertions fire at the first clock edge. The synchronized reset can start low in simulation, so no falling edge resets the flops behind it before that edge. Silicon resets on the level; the testbench or the synchronizer model still needs a fix.
   * - Reduced build streaming
     - In the reduced build unit-stride loads stream at about 0.65 EG per cycle, because each 4-EG load holds a pre-translation entry for a full round trip.
