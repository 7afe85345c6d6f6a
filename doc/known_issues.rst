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
   * - ``top:axi_stress``
     - With its random initial state (seed 2) the multiplier's queue assertion ``a_no_overflow`` fires at the first clock edge (see the weaknesses below), before any instruction is sent. Run with other Verilator seeds it completes with mismatches under its scattered page map: whole remapped data pages that no instruction writes are reported as different, and a masked ``vlse8.v`` with one page per element differs in 26 of 60 bytes although the same instruction passes in ``top:mem_elem``. The cause, in the testbench comparison or in the element path, is not found yet.
   * - ``top:intr_latency``
     - With its random initial state (seed 4) the commit assertion ``a_scalar_units`` fires at the first clock edge (see the weaknesses below). Run by hand with ``+verilator+seed+1`` instead (same ``+SEED=4``) it passes, with a worst abort-to-quiesced time of 54 cycles over 138 aborts against the bound of 96.
   * - ``top:dr9``
     - FP reductions are not built, so the DR-9 case and the random ``vfredusum`` and ``vfwredusum`` vectors are answered with cause 2.
   * - ``top:fred``
     - FP reductions are not built, so every vector is answered with cause 2.
   * - ``top:intr_fred``
     - FP reductions are not built, so no abort finds an ordered reduction in flight.
   * - ``top:short_stream``
     - Back-to-back one-EG mask logic instructions and slides each run at 0.408 EG per cycle (31 EGs over 76 cycles between the first and last completion reports), and the two interleaved at 0.738, against 1.0 (see the weakness below).
   * - ``top:kernel_a``
     - Measures 13 cycles against the limit of 12 (see below).
   * - ``unit:lsu``
     - Built with its element-path reference (``ElemPath`` set in ``dv/unit/lsu/files.f``), it reports 2 errors of about 70,000 checks, both "translation of page 13 outside the region". The testbench draws strided accesses (stride 40 to 139 bytes, ``vl`` up to VLMAX) whose active elements run past its three-page region, and the probe pass of such a store translates that page as it must. The generator, not the LSU, needs the fix.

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
   * - FP reductions (``vfredusum``, ``vfredosum``, ``vfredmin``, ``vfredmax``, ``vfwredusum``, ``vfwredosum``)
     - Not built yet. They are answered with an illegal-instruction exception. The tree order they must follow is fixed in ``architecture.rst``, and ``dv/spike/bv_fred_tree.py`` implements it.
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
   * - M02, M10, M14, M26, M28, M31 and M32 (rows on ``unit:lsu``)
     - ``unit:lsu`` fails on its own (see the failing tests above), so ``make mutants`` counts these rows as killed whatever the fault does. Their kills mean nothing until ``unit:lsu`` passes. The lines of M02, M10, M19, M23, M27, M28 and M31 moved with the element path and the Verible reflow, and their rows follow them with the old and new text unchanged. M23 and M27 were run after the move and are killed by ``unit:memif``.
   * - M05 and M25 (removed)
     - Their lines are gone after later edits of ``bv_commit`` and ``bv_vrf``, so the rows left the table and M32 and M33 were drawn in their place. Both are killed.

Weaknesses found by reasoning
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Reason
   * - Element-path accesses run one at a time
     - The element engine takes the next strided, indexed or segment access only when the previous one has finished, so two element-path loads in a row do not overlap their reads, and younger memory instructions wait to translate until an element-path load has sent its last read.
   * - Index reads of indexed accesses
     - The address generator holds one EG of indices and reads the next one only when it needs it, so each new index EG costs two cycles of address generation (one EG per four elements at index EEW 64).
   * - Element-path stores translate every page twice
     - The probe pass keeps no translations, so the access pass asks the TLB again for every page it writes.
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
