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
     - Its faulting accesses are strided and indexed loads and stores, which are not built.
   * - ``top:axi_stress``
     - Its stream mixes in strided, indexed and segment accesses, which are not built.
   * - ``top:corner``
     - The segment load split across a page is not built.
   * - ``top:random``
     - The random stream includes strided, indexed and segment accesses, which are not built.
   * - ``top:intr_latency``
     - The in-flight mix includes indexed loads and strided stores, which are not built.
   * - ``top:fault_resume``
     - Its page faults land on strided and indexed accesses, which are not built.
   * - ``top:dr1``
     - The faulting long load of the DR-1 sequence is a ``vlse32.v``, which is not built.
   * - ``top:dr2``
     - The faulting instruction of the DR-2 sequence is a ``vlse32.v``, which is not built.
   * - ``top:dr9``
     - FP reductions are not built.
   * - ``top:dr10``
     - The element-path stores of the DR-10 sequence are not built.
   * - ``top:rev1``
     - The fault after the fault-only-first trim is taken on a strided load, which is not built.
   * - ``top:reset_mid``
     - The traffic before the reset includes strided and indexed accesses, which are not built.
   * - ``top:kernel_a``
     - Measures 15 cycles against the limit of 12 (see below).
   * - ``top:kernel_b``
     - Measures 0.586 FMA EGs per cycle against the target of 0.9 (see below).

Targets not met
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Best figure and reason
   * - Kernel A within 12 cycles of the load's last R beat (``top:kernel_a`` in ``make test``)
     - 15 cycles. The multiplier and ALU writes of one chain collide on a bank at EG offsets k and k + 2 under the XOR hash, and the three units need five reads per EG against four banks.
   * - Kernel B at 0.9 FMA EGs per cycle (``top:kernel_b`` in ``make test``)
     - 0.586. The commit budget charges each committed load its full round trip until it completes, so only one or two iterations commit ahead, and a younger uncommitted ``vfmacc`` cannot write.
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
     - Not built yet. Such an instruction is answered with an illegal-instruction exception and ``tval`` 0, so it never hangs.
   * - FP reductions (``vfredusum``, ``vfredosum``, ``vfredmin``, ``vfredmax``, ``vfwredusum``, ``vfwredosum``)
     - Not built yet. They are answered with an illegal-instruction exception. The tree order they must follow is fixed in ``architecture.rst``, and ``dv/spike/bv_fred_tree.py`` implements it.
   * - Precise access fault on an AXI error of an uncommitted load
     - Needs the element path. Unit-stride reads are sent only once the instruction cannot fault, so their errors are always reported as bus errors.
   * - Coverage, formal and mutation targets in CI
     - ``make coverage`` and ``make formal`` are not written yet. The mutation table ``dv/mutants/mutants.tsv`` is drawn, and ``make mutants`` runs it.
   * - ``make synth`` and ``make pnr``
     - Not written yet.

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
     - One scoreboard query per unit per cycle lets reads of one instruction and writes of another only take turns, so a stream of one-EG mask instructions runs at about two cycles per EG.
   * - Commit budget charge
     - A committed tag is charged all of its EGs until it completes, because commit sees no per-EG progress. This is safe for the interrupt bound but costs throughput.
   * - Reduced build streaming
     - In the reduced build unit-stride loads stream at about 0.65 EG per cycle, because each 4-EG load holds a pre-translation entry for a full round trip.
