Brayton-VPU architecture
========================

Brayton-VPU executes RISC-V V 1.0 instructions for one RV64 application core. The core sends vector
instructions in program order with their scalar operands, and the unit answers each with a commit
response. The unit owns the vector register file and the vector CSRs. It reaches memory through its
own AXI4 manager, after translating every page through the core's TLB. The ports and the protocol
seen by the core are in the interface specification. This document explains how the inside works.

The default build has VLEN 512 and four 64-bit lanes, so DLEN is 256 bits. We call one
DLEN-wide half of a register an element group (EG). The register file holds 64 EGs, and an EG is
also the width of one AXI beat. Every execution unit moves at most one EG per cycle, and units
chain on EGs, so a consumer can start on EG 0 of a register while its producer is still working on
EG 1.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Top module
     - Job
   * - Issue and decode
     - ``bv_issue``, ``bv_decode``
     - 8-entry instruction queue, decode of one instruction per cycle, ``vtype``, ``vl``, ``vstart`` and ``vxrm`` state, the ``vsetvl`` family, legality checks, tag allocation and in-order dispatch
   * - Commit and trap
     - ``bv_commit``, ``bv_commit_csr``, ``bv_commit_abort``, ``bv_commit_ld_err``
     - 16-tag in-order window, commit responses and completion reports, committed copies of the vector state, ``vxsat`` and ``fflags`` accrual, flush, abort and quiesce, classification of load bus errors, bus-error syndrome
   * - Scoreboard
     - ``bv_scoreboard``
     - EG ranges read and written by each tag in flight, read and write progress, hazard checks for every unit's next EG
   * - Register file
     - ``bv_vrf``, ``bv_lane``
     - per lane four 1R1W banks of 16 x 64 bits, read arbiter, write ports with write-through, write-slot reservation, ``v0`` shadow
   * - Integer ALU
     - ``bv_alu``, ``bv_alu_lane``
     - add, logic, shifts, compares, min and max, carry ops, merges, extensions, widening and narrowing, averaging and saturating ops, ``vssra`` and ``vnclip``, one stage
   * - Multiply and divide
     - ``bv_mdu``, ``bv_mul_lane``, ``bv_div_lane``
     - SEW-partitioned 64 x 64 multiplier in three stages with multiply-add, ``vmulh`` and ``vsmul``, early-out iterative divider
   * - Floating point
     - ``bv_fpu``, ``bv_fma_lane``, ``bv_fdiv_lane``
     - five-stage FMA (one binary64 or two binary32 per lane) that also carries conversions, compares, sign ops, classify and the estimates, iterative divide and square root
   * - Mask
     - ``bv_mask``
     - mask logic, ``vcpop``, ``vfirst``, ``vmsbf``, ``vmsif``, ``vmsof``, ``viota``, ``vid``
   * - Permute and reduction
     - ``bv_perm``, ``bv_perm_fred``
     - scalar moves, slides, whole-register moves, ``vrgather``, ``vrgatherei16``, ``vcompress``, integer and FP reductions
   * - Load-store
     - ``bv_lsu``, ``bv_lsu_ptq``, ``bv_lsu_access``, ``bv_lsu_wb_ctrl``, ``bv_lsu_st_ctrl``
     - every RVV memory instruction, the pre-translation queue, the translation port, realignment, memory ordering
   * - Memory interface
     - ``bv_mem_if``
     - AXI ID allocation, 64-entry load reorder buffer (LROB), write-data buffer, bus errors

The six chaining units are the ALU, the multiply and divide unit, the FPU, the mask unit, the
permute unit and the LSU. Each has a sequencer, which is its control half. The sequencers of the
ALU, the multiplier and the FPU sit outside the lanes and drive the same operation into every
``bv_lane`` in the same cycle. ``bv_lane`` holds one lane's register-file banks and its ALU,
multiplier, divider, FMA and FP divider datapaths. The mask, permute and load-store units work on
whole EGs and cross lanes freely.

Common blocks live in ``rtl/common``: the FIFO, the oldest-first and round-robin arbiters, the
RAM wrappers ``bv_ram_1r1w`` (flops, byte enables, write-through) and ``bv_ram_1rw`` (one-port,
mapped to the ASAP7 macro) and the reset synchronizer.

Element groups and lanes
------------------------

Elements are stored in the natural byte order. Byte ``b`` of a register sits in EG ``b / 32`` of
that register, in lane ``(b mod 32) / 8``, at byte ``b mod 8`` of the lane's 64-bit word. The
physical EG index of byte ``b`` of register ``v`` is ``2v + b / 32``. For example, element 5 of
``v3`` at SEW 32 is byte 20, so it is in physical EG 6, lane 2, upper half of the lane word.

Element-wise arithmetic at one SEW therefore never leaves a lane. Widening, narrowing and
extension instructions need elements from half (or a quarter, or an eighth) of a source EG, and a
fixed shuffle in the operand stage packs those narrow elements into the low bits of each lane
word before they enter the lane. A narrowing lane returns its narrow results packed in the low 32
bits, and the writeback stage places two such halves into one destination EG. Mask, permute,
reduction and memory paths cross lanes through their own shuffles.

The lanes run in lockstep. A unit that issues EG ``k`` issues it in all lanes in the same cycle,
so one sequencer controls a unit in every lane and the bank arbiter makes one decision for all
lanes.

Instruction flow
----------------

The issue port writes the 8-entry instruction queue. Decode takes the head, reads the current
``vtype``, ``vl`` and ``vstart``, checks legality and builds a micro-op (``bv_uop_t``). The
micro-op carries the unit and its operation, SEW, LMUL, the EEW flags for widening, narrowing and
extension, the tail and mask policies, ``vl``, ``vstart``, the register numbers, the scalar
operand, ``frm``, ``vxrm``, the store count for memory ordering, and the physical EG range of every
register operand. Decode computes the ranges once so the scoreboard and the sequencers never
need LMUL arithmetic.
At SEW 32 decode also replaces an FP scalar that is not NaN-boxed with the canonical NaN, so the
FPU and the permute unit take the low 32 bits of the micro-op's scalar as they are.

Decode is split by instruction class. ``bv_decode_opv`` holds the OP-V table, ``bv_decode_mem``
gives a memory instruction its access shape, register groups, ``vl`` and legality, and
``bv_decode_cfg`` handles ``vsetvl`` and the CSR instructions. ``bv_decode`` applies the common
SEW, LMUL and overlap rules and builds the micro-op.

``vsetvl`` instructions and CSR instructions finish in decode and go straight to commit with their
result. Illegal instructions take a tag and are reported in order with cause 2. Dispatch gives
every other micro-op a tag from the commit window and places it in its unit's input queue, in
program order, while the scoreboard and commit record it in the same cycle. After dispatch the
decode copy of ``vstart`` returns to zero, because only the first instruction after a trap
return sees a nonzero ``vstart``. A fault-only-first load stops decode until the LSU has resolved
its final ``vl``.

Decode's ``vtype``, ``vl``, ``vxrm`` and ``vstart`` run ahead of commit. ``bv_commit_csr`` keeps the
committed copy of each, and the bus-error syndrome. It updates them when a ``vsetvl`` or CSR tag commits and when a
fault-only-first load commits with a trimmed ``vl``. It sets the committed ``vstart`` from every
exception and interrupted response and clears it when any other instruction commits, except a CSR
write to ``vstart``. Every flush reloads decode's copy from the committed copy before
``quiesced_o`` rises or the next instruction is decoded.

Each sequencer works through its instruction one EG at a time. For each EG it asks the scoreboard
whether its sources are ready and whether it may write its destination, requests the banks
through the arbiter into its operand queues, and issues the EG into the lane pipelines once every
operand is present. Every pipelined unit has one fixed latency for all its operations (ALU 1,
multiplier 3, FMA 5), and shorter internal paths are padded to it. A fixed-latency unit reserves
the destination bank's write slot when it issues an EG, so its pipeline never stalls.
Variable-latency writers (the dividers, the LSU, the mask and permute units) hold results in their
own buffers and take write slots that nobody reserved. Arbitration always favours the oldest tag,
and an older tag never waits on a younger one.

Prestart, tail and masked-off elements are not written: the write carries byte enables.
Agnostic elements are left undisturbed. Results that produce a mask (compares, ``vmadc``,
``vmsbc``, the FP compares) are collected in a mask accumulator until an EG of mask bits is
complete, merged with the old destination bits read as an extra operand, and written as whole EGs.

The ``v0`` mask is also kept in a VLEN-bit shadow register that every sequencer reads, so masked
instructions need no bank read for the mask. The shadow takes each write of ``v0`` in the cycle
the banks take it and shows it from the next cycle. It does not forward the write cycle, because
that would put the write-data assembly of every writer in front of every mask path.

Chaining and the scoreboard
---------------------------

The scoreboard tracks hazards on physical EGs. For each tag it stores the EG ranges of its
sources (``vs1``, ``vs2``, the old ``vd`` where it is an operand, and ``v0`` as a separate source)
and of its destination, and two kinds of progress pointer: for each source, the lowest EG it still
has to read, and for the destination, the lowest EG it has not yet written. A widening
destination or a narrowing source covers twice the EGs of the other side. Writers write their
destination EGs in increasing order and readers read their sources in increasing order.

Each unit asks one question per cycle from a register: may this tag read these source EGs in the
next cycle and write this destination EG. The scoreboard checks the question of cycle ``t``
against every older tag in parallel, using its state of ``t`` (the registered pointers, with the
registered announces of ``t`` counted as written), and registers the answer, so the unit sees it
in ``t + 1`` (``ans_o``). The mask and permute units hold several instructions at once, reading
for one while the results of an earlier one wait in their write queue, so each of them also has
a write-only question of its own, answered the same way (``wr_ans_o``). Its read question and its
write question name different tags, which lets a stream of one-EG instructions move one EG per
cycle.

.. list-table:: Registered answer of unit ``u`` in cycle ``t + 1``
   :header-rows: 1

   * - Field
     - Meaning
   * - ``go``
     - The question of cycle ``t`` has no RAW, WAR or WAW hazard against an older tag and, if it
       writes, the tag has write permission.
   * - ``wt[s]``
     - Only with ``go``. Source slot ``s`` is read, and its EG is written whole in ``t + 1`` by an
       older tag whose announce was registered in ``t`` (a fixed-latency announce with its full
       flag, or a variable write granted a cycle ahead with ``full``). A read request for it in
       ``t + 1`` is served from the write-through.

For a live tag an answer can only turn from wait to go, because write and read pointers only
advance, write permission is never withdrawn and older tags only leave. A unit can therefore
hold a go answer and use it in a later cycle. It drops the held answers of a tag that is killed
or stopped. For example, when the multiplier's announce of ``v8`` EG 3 (full) is in its register
in cycle ``t``, a chained ``vadd`` asking for that EG in ``t`` gets go with ``wt`` set in
``t + 1``, requests the EG in ``t + 1`` and takes it from the multiplier's write data in that
cycle. The combinational answer of the same question in its own cycle (``ok_o``, ``wr_ok_o``) is
still given for units that read under it.

* Read of EG ``p`` (RAW): no older tag writes ``p`` with its write pointer at or below ``p``.
* Write of EG ``p`` (WAR): no older tag reads ``p`` with its read pointer at or below ``p``.
* Write of EG ``p`` (WAW): no older tag writes ``p`` with its write pointer at or below ``p``.
* Write permission: the tag is committed or is the oldest uncommitted tag.

A tag never blocks itself, which makes the legal widening overlap work. A resumed instruction
starts its pointers at the EG of ``vstart``, clipped to the end of each range, so an instruction
whose ``vstart`` lies past its register group owes no EG. A writer marks its tail EGs written
when it finishes. Segment loads, loads of two or more whole registers, whole-register moves,
slides, gathers and reductions publish their destination only when they finish. Every other
writer, ``vcompress``, ``vmv.s.x`` and ``vfmv.s.f`` included, has each EG counted written at its
announce. A masked tag keeps ``v0`` as a source until it has issued the last EG that uses those
mask bits, so a younger writer of ``v0`` waits for it (WAR) and its own issue waits for older
writers of ``v0`` (RAW).

A store writes no register. Its entry holds the data group as the old ``vd`` source and has an
empty destination, so no reader of the group waits for it (a younger store of the same register,
or a masked instruction after a store of ``v0``), and only its read pointer keeps younger writers
of the group waiting (WAR). The store sequencer and the element path read the data of a
unit-stride, whole-register, strided or indexed store in increasing EG order and report each
read, so a younger writer of an EG waits until the store has read that EG. A segment store reads
its fields out of EG order and reports no read progress, so its read pointer stays at the first
EG of the group until it finishes, and a younger writer of any EG of the group waits for that.
For example, after ``vse32.v v8`` at LMUL 2 a ``vle32.v v8`` writes EG 0 of ``v8`` once the store
has read it, while after ``vsseg2e32.v v8`` a ``vadd.vv v9`` waits until the segment store
finishes.

The ``v0`` check of a masked read looks at the registered write pointers only, so an announce of
``v0`` does not count as written until the cycle after it. A sequencer, the mask unit and the
permute unit sample the shadow at least one cycle after their question, which is then the cycle
after the write. The LSU samples ``v0`` in the cycle of its question (the page check of a masked
unit-stride access), so for its questions the check is registered once more and go comes a cycle
later still. In that registered check a tag dispatched in the cycle before counts as a writer of
``v0`` unless it is a store, because its pointers are not loaded yet. For example, when the ALU
announces the last EG of ``v0`` in cycle A, a masked ``vadd`` gets go for its question of A + 1 and
samples the mask in A + 2, and a masked ``vle32`` gets go for its question of A + 2.

A writer announces each write one cycle ahead, and a bank returns the new data to a read of the
same word in the cycle of the write. The scoreboard counts an announced EG as written in the
announce cycle, because every announce it takes leaves a register of its writer, so a chained
read is requested in the write cycle. A consumer therefore reads an EG in the cycle its producer
writes it, with no extra arbitration cycle per hop. When the producer is the ALU or the
multiplier and its write covers every byte of the EG, the chained read takes the data from the
producer's write bus instead of the bank, so it needs no bank read port (see the register file
below).

Registered announces are those of the fixed-latency pipelines and the variable writes that won
their write slot a cycle before (see the register file below). The multiplier and the FMA
announce from the pipeline stage before their last, and the one-stage ALU reserves its slot and
registers its announce in the cycle before it issues. A step whose write the ALU has announced
always issues with that write, so an abort stops the ALU at a later boundary. The dividers, the
LSU, the mask unit and the permute unit request their write slot a cycle before they announce, so
their announces are registered too. The write pointers move only on these two kinds of
announce (``fix_ann_i`` and the register file's ``wr_early_i``). A variable announce that was not
granted a cycle ahead would not be counted at all, and ``bv_sb_check`` asserts that none is sent.

Each sequencer's question leaves a register. The front forms the question of the next cycle from
the state it takes at the clock edge (the next step, the loaded micro-op, the operands granted so
far) and asks it whether or not the step can use the answer. A step that is killed, stopped or
has no room in the operand buffer sends no read request, whatever the answer. For a unit that
reads under the combinational answer, the only path between units that remains inside one cycle
is therefore the question register, the scoreboard answer, the unit's read request, the bank read
arbiter and the grant register. Under the registered answer that path ends at the answer
register.

Register file
-------------

Each lane has four banks of 16 words by 64 bits with byte enables, one read port and one write
port each (``bv_ram_1r1w``). Physical EG ``p`` lives in word ``p >> 2`` of bank
``p[1:0] ^ p[3:2] ^ p[5:4]`` in every lane. The XOR fold puts the same EG of two register groups
in different banks in most cases. For example ``v0``, ``v4``, ``v8`` and ``v12`` at LMUL 4 start in
banks 0, 2, 1 and 3.

Register-file control (``bv_vrf``) makes one decision per bank for all lanes. It is split into a
read queue per requester, the bank arbiter, the read crossbar and one write-slot block per bank.

.. list-table:: Parts of the register-file control
   :header-rows: 1

   * - Module
     - Contents
   * - ``bv_vrf_rdq``
     - queue of up to three waiting read requests of one operand slot of one unit, its room flag
   * - ``bv_vrf_rdarb``
     - oldest-tag arbitration of each bank's read port, shared reads of the winning EG
   * - ``bv_vrf_rdxbar``
     - bank data with the parked and arriving writes merged over it, write-through and forward
       selection for every requester
   * - ``bv_vrf_wslot``
     - write-slot reservations and requests of one bank, its two write slots of the cycle, its
       one-entry write buffer and its write port
   * - ``bv_vrf``
     - the blocks above, write grants, the ``v0`` shadow and the assertions

Reads
~~~~~

Each operand slot of each unit is one requester, so there are 18. A request names a tag, a
physical EG and a write-through flag (``wt``). During the move to registered reads the register
file serves two protocols, chosen per unit by the parameter ``RegRead`` (one bit per unit, indexed
by ``bv_unit_e``). ``bv_vpu`` sets it to zero for now, so every unit still uses the old one.

Under the registered protocol the request leaves the unit's registers and is served in one of two
ways. A request with ``wt`` set is served from the whole write of its EG that goes into the bank in
that same cycle, from the port write or from the write that parks in the buffer. Its data is on
``rd_wt_data`` with ``rd_wt_vld`` in the request cycle, and it never reaches the arbiter. The
scoreboard's registered answer tells the unit when it may set ``wt``, and the unit may set it only
when nothing of this requester is still waiting. Every other request joins its requester's queue.
The queue offers its oldest request to the arbiter, or the arriving request when nothing waits,
so each requester is served in request order. The arbiter's grant comes back registered on
``rd_gnt_q`` in the next cycle, with the bank data on ``rd_data`` in that same cycle.

.. list-table:: Registered read, requester of unit ``u``, operand slot ``s``
   :header-rows: 1

   * - Cycle
     - Unit
     - Register file
   * - ``t``
     - sees ``rd_room`` high
     - room is a register, high when at most one request waited at the end of ``t - 1``
   * - ``t + 1``
     - sends ``rd_req`` from registers
     - serves ``wt`` at once (``rd_wt_vld``, ``rd_wt_data``), or queues the request and offers
       the queue's head to the arbiter
   * - ``t + 2``
     - takes ``rd_data`` when ``rd_gnt_q`` is high
     - the bank reads the word the arbiter chose in ``t + 1``

Room leaves space for the request that the unit sends in the cycle it sees room fall, so three
entries are enough and the unit can send in every cycle. Room is low in the first cycle after
reset. A request that loses its bank stays at
the head and is offered again in the next cycle, while the next request waits behind it. A lost
bank therefore costs the requester exactly one cycle. Bank data of a grant made in ``t`` and a
write-through serve of a request sent in ``t + 1`` arrive in the same cycle. They belong to
consecutive requests, bank data first, and the unit's operand queues take them in that order.

A kill (``kill_i``) drops every queued request of the killed tags without data. A killed request
that was granted in the cycle before still returns its data, and units ignore it. Stopped tags are
served normally.

The arbiter grants each bank's read port to the oldest requesting tag, counted from the window
head, with ties to the lower requester index. Requests of both protocols compete there. Every
other request for the EG that the bank reads shares the read.

Under the old protocol a request is granted in its own cycle (``rd_gnt``) and its data follows in
the next. A read of an EG whose full write a fixed-latency pipeline announces in that cycle is
granted without a bank port and gets the unit's write data in the next cycle. The ALU and the
multiplier say with each announce whether the write is full (``wr_fix_full``), and FPU writes are
never forwarded. This path is removed once every unit has moved.

Writes
~~~~~~

A bank takes at most two writes per cycle, one to its write port and one to a one-entry write
buffer. The multiplier and the FMA reserve the write port of the destination bank at issue, for the
cycle their result leaves the pipeline, and always get it. Every other write wins its slot one
cycle before its announce, so the slot of cycle ``N + 1`` is settled in cycle ``N - 1``:

.. list-table:: Write of EG ``p`` in cycle ``N + 1``
   :header-rows: 1

   * - Cycle
     - Writer
     - Register file
   * - ``N - 1``
     - requests bank ``b`` of ``p`` (``wr_req``), with ``full`` when every byte is written
     - grants the slot (``wr_req_gnt``)
   * - ``N``
     - announces ``p`` from a register (``wr_ann``)
     - places the write on the port or in the buffer, and shows the granted request, its
       ``full`` flag included, to the scoreboard from a register (``wr_early``)
   * - ``N + 1``
     - presents data and byte enables
     - writes the port or the buffer

In cycle ``N - 1`` the ALU's reservation for the step it will issue in ``N`` goes first, and then
the oldest requesting tag of the bank. The first of them takes the port unless the multiplier or
the FMA holds it. The second takes the buffer if the buffer is sure to be empty in ``N + 1``,
that is, it holds nothing in ``N`` and nobody was given the buffer of ``N``. A third waits and asks
again. A writer that is granted never withdraws its announce, and one that is killed meanwhile
writes with no byte enables. A writer does not request for a tag that is killed in the request
cycle. The integer divider and the FP divide and square root write this way, one EG at a time,
so the request costs them a cycle per EG and nothing else. The LSU, the mask unit and the
permute unit write this way too, and they can request in every cycle, so a stream of their
writes moves one EG per cycle (see LSU register writes, under Memory, and Permutes and
reductions).

The write grant of a slot (``wr_gnt``) is formed only from the request granted in the cycle
before. Every variable announce must have been requested a cycle ahead, and an assertion checks
this. The slot keeps the writer's ``full`` flag (``wr_fix_full`` for fixed pipelines, the
request's ``full`` for the others), so the write-through knows which writes of a cycle are whole.

A write that parks keeps its byte enables. When the buffer holds a write, the port drains it
ahead of any arriving write, and the arriving write parks in its place. A later write to a parked
word therefore waits until the parked one has landed, and the writes of one word reach the bank
in the order their slots were given. The scoreboard gives them in tag order, and the assertion
``a_land_order`` checks the tags as the writes land. A bank read returns the stored word with the
parked entry, then the first and then the second write of the cycle laid over it byte by byte.
A read of an EG that is written partially in cycle ``W`` goes through the arbiter and reads the
bank in ``W + 1``, so it sees every byte written up to ``W`` whether the write landed or parked.
For example, if ``vadd.vv v8,v12,v16,v0.t`` parks ``v8`` EG ``y`` behind a masked load of ``v4``
that holds the port, a chained store that reads ``v8`` EG ``y`` gets the undisturbed bytes from
the bank and the new bytes of the add from the buffer.

The ``v0`` shadow takes both writes of each bank in their write cycle, so a parked write of ``v0``
is seen when it parks, and it shows them from the next cycle.

Commit, traps and interrupts
----------------------------

An instruction commits when the unit can promise that it will finish without a trap and without
being aborted. Commit is in order, and the commit response is sent at commit. The core retires a
vector instruction, and any younger instruction, only after that response.

Only committed tags and the oldest uncommitted tag may write architectural state. Younger
uncommitted tags may read operands, translate and send AXI reads into the LROB, but they write
nothing to the register file, the CSRs or memory. This rule keeps traps precise while
instructions chain.

A tag commits when every older tag has committed, it is known not to fault, and the remaining
work of every committed tag plus its own fits the commit budget. Arithmetic, mask and permute
instructions are fault-free at dispatch. Unit-stride, whole-register and fault-only-first memory
instructions are fault-free once their pages are translated and their ordering waits are met.
Long instructions commit only when they complete, and while they are the oldest uncommitted tag
they can be aborted. These are the integer divider, FP divide and square root, strided, indexed
and segment memory instructions, ``vrgather`` and ``vrgatherei16``, and the ordered FP reductions.
Instructions that return a scalar commit when the value is known.

The budget charges each tag its unit's full read-to-write latency plus its EGs, because a chain of
dependent committed instructions drains one latency per hop, not one cycle per EG. The latency of
a hop is counted from the cycle the producer writes an EG to the cycle the consumer writes the EG
that depends on it. The charges below are set in ``bv_ctrl_pkg``.

.. list-table:: Commit charges
   :header-rows: 1

   * - Instruction
     - Charge in cycles
     - Where the latency comes from
   * - ALU
     - 2 + EGs
     - read through the bank in the producer's write cycle, one stage
   * - Multiplier
     - 4 + EGs
     - three stages
   * - FPU
     - 6 + EGs
     - five stages
   * - Mask and permute
     - 4 + EGs
     - the cross-lane port's request register, the bank read, the operand return and the write
       port requested in the cycle the result returns
   * - ``vcompress``
     - 7 + EGs
     - as for permutes, with the result formed a cycle after the step returns, the write question
       asked from the write queue a cycle after that and the write port requested a cycle later
   * - Integer reduction
     - 15 + EGs
     - the step register and the butterfly tree
   * - Unordered FP reduction
     - 3 per add and per fold level, 1 per source EG, plus 13
     - the serial adds, each source EG asked for once the one before is in the adder, then the add
       of ``vs1[0]``, the port pipeline, the first read and the write
   * - Load
     - 32 + EGs, 2 + EGs once landed
     - the 30-cycle round trip plus realignment and write, and only realignment and write once
       every burst of the load is in the LROB
   * - Unit-stride store
     - 4 per write burst and 1 per beat, plus 36 once for all committed stores
     - the turnover of the eight write slots, and the wait of the first committed bursts for a
       slot that a finished store still holds (see Interrupt bound)

For example ``vfredusum`` at SEW 32 and LMUL 4 makes 8 adds and 3 fold levels over 8 source EGs
and is charged 3 x 11 + 8 + 13 = 54. At LMUL 8 (16 adds, 3 levels, 16 source EGs, 86) it is over
the budget and treated as long, and so is ``vfwredusum`` at LMUL 8 (32 adds, 2 levels, 131). The charge of a tag is
released when it completes, which for a store is when its last beat goes to the write-data
buffer. An instruction whose own charge exceeds the budget is treated as long. The default budget
is 72 cycles, and Interrupt bound below shows that it keeps an interrupt within 96.

Decode counts a store's bursts and beats from the page offset of its base address and its byte
span from element 0 (``vl`` times EEW, or the whole register group). A burst ends at a page
boundary or after 16 beats, so a register group takes at most two. An aligned one-EG
``vse32.v`` is charged 4 + 1 = 5, the same store at a misaligned base 4 + 2 = 6, and an LMUL 8
``vse32.v`` that crosses a page 2 x 4 + 17 = 25. Commit checks the candidate against 72 - 36 = 36
while any committed store is incomplete or the candidate is itself a store, and against 72
otherwise. Seven aligned one-EG stores fit beside the round trip (36 + 7 x 5 = 71), so with the
oldest uncommitted store eight stores may write at once, which is enough for a stream of one-EG
stores to move one W beat per cycle (``top:store_rate``). Commit takes the LSU's safe report in
the cycle it arrives rather than from its own flag a cycle later. The first store of a stream
starts in the cycle it is reported safe, and with the registered flag the second store got its
write permission a cycle after the first store's only beat.

A mask or permute hop runs as follows when the banks never refuse. The producer announces EG
``p`` from a register in cycle ``N`` and writes it in ``N + 1``, and the scoreboard counts it as
written in ``N``. The consumer's question for its step is answered in ``N``, its bank requests
leave from the request register in ``N + 1``, the operands arrive in ``N + 2`` and the step
returns in ``N + 3``. Its write question was asked in ``N + 2``, so the result requests its write
port in ``N + 3``, announces in ``N + 4`` and writes in ``N + 5``, four cycles after the producer.
A reduction result names itself a cycle before it is ready, so it writes in the same way. A gather
or ``vcompress`` step is registered after its byte crossbar or its mask select, and its result
leaves a cycle after the step returns. A gather result names itself when its step returns, so it
writes a cycle after a slide would. A ``vcompress`` result is known only after the register,
because the EG that fills up depends on the mask bits, so it writes three cycles after a slide
would and is charged 7. An integer reduction registers each source EG before it adds it, so its
fold starts a cycle after its last step returns, which the charge of 15 covers. In ``unit:mask``
and ``unit:perm`` a 16-EG ``vid.v`` and a 17-EG slide take 25 cycles from dispatch to report, and
an LMUL 8 ``vredsum.vs`` at SEW 8 takes 32. An FP reduction asks for a source EG only once the one
before has gone into its adder, and the step then takes 4 cycles through the port, one more than
an add, which is why it is charged a cycle per source EG on top of the adds.

A memory fault is raised when the faulting tag is the oldest uncommitted tag. Elements below the
faulting element finish, nothing at or past it is written, and the response carries the cause,
``tval`` and ``vstart``. A fault-only-first load that faults past element 0 trims ``vl`` instead and
commits normally.

Every exception response, the illegal instruction included, and every interrupted response
flushes all younger tags, the decode stage and the instruction queue. Flushed instructions get no
response, and the core sends them again after the trap. Their outstanding AXI reads are drained
and dropped. The exception and interrupted responses carry the ``fflags`` and ``vxsat`` accrued by
the elements below ``vstart``, so a resumed run accrues exactly the flags of an unbroken one.

An interrupt starts when the core raises ``abort_req_i``. The issue port stops accepting, decode
stops, and the queue and decode are flushed. The oldest uncommitted tag stops at its next EG
boundary (an iterative unit drops its partial EG), lets its in-flight EGs write, and is reported
as interrupted. Element-path memory instructions stop at their next element, because one EG can
hold 32 single-beat accesses. The vstart-zero instructions restart from the beginning. Younger
tags are flushed and committed tags drain. Translation requests are not waited for: the LSU counts
the requests outstanding at the abort and discards that many responses as they arrive. A request
still in the LSU's holding register is dropped if it is not yet offered to the TLB, and sent and
later discarded if it is. Then ``quiesced_o`` rises.

Commit raises ``quiesced_o`` once every unit reports itself idle. The LSU does so only when its
queue is empty, no store drains, no translation request is held, the memory interface's write
side is empty and its read side is settled. The memory interface forms both flags from
registers. The write side is empty (``w_idle``) when its AW queue and write-data buffer are empty
and every AW sent has had its WLAST. The read side is settled (``ar_settled``) when its two-entry
AR queue is not full. The queue head is always offered on AR, so a full queue is the only way a
read can wait unoffered, which with ARREADY low happens to the AR of a flushed load behind the
one on the port. We wait for that AR to reach the port instead of dropping it, because the LROB
has already given it a read ID and slots. A read, AW or beat handed over in one cycle shows in
those registers in the next, and the LSU is not idle in the cycle it hands one over
(``a_idle_no_read`` and ``a_idle_no_write`` in ``bv_lsu``), so the flags never look settled
while a request is on its way. Only the AR on the port, B responses, R data of flushed loads and
translation responses can then be outstanding.

Interrupt bound
~~~~~~~~~~~~~~~

From ``abort_req_i`` we wait for the committed work to drain, for the oldest uncommitted tag to
stop, and for the trap path from the last done report to ``quiesced_o``, which takes about 6
cycles (done report, commit, kill, idle, flush, quiesced). Committed work drains within the sum of
its charges, and the budget keeps that sum within 72 cycles, so 78 of the 96 are accounted for.
The oldest uncommitted tag stops alongside the committed work, at its next EG or element boundary
or once its outstanding reads return. An uncommitted store stops after the committed stores ahead
of it, as worked below. The remaining 18 cycles cover bank and write-port conflicts, which the charges do
not model.

The sum holds because a tag writes one EG per cycle once older work is out of its way, and a
consumer writes its EG ``k`` at most one hop after its producer writes EG ``k``. The last EG of a
committed chain is therefore written at most the sum of the charges (hop plus EGs) after the
abort. A committed load never waits for the reads of a flushed load, because reads are sent in
program order, and a committed memory instruction has met its ordering waits, so committed loads
and stores never wait for each other.

Stores share the eight write slots in program order. A store is done once its last beat has a place
in the write-data buffer, but the LSU is idle only once that beat has left on W, so it is enough
to bound when the beats leave. The bound assumes the requirement's 30-cycle memory for writes too
(B 30 cycles after WLAST, AW and W never stalled), so a slot is free again 31 cycles after the
WLAST of its burst. Number the bursts of the committed stores 1, 2 and so on in program order. Burst ``j``
takes the slot that burst ``j - 8`` frees, and its AW leaves within 36 + 4j cycles of the abort plus
the charges of the older work.

- For ``j`` above 8, burst ``j - 8`` is committed and bounded the same way. The eight bursts from
  ``j - 8`` to ``j - 1`` are charged 4 each, and their 32 cycles cover the 31 of the slot.
- For ``j`` up to 8, burst ``j - 8`` belongs to a store that finished before the abort and is no
  longer charged. If it still has beats to send, they sit in the 16-beat write-data buffer ahead
  of at least one beat of each of the ``8 - j`` finished bursts behind it, so at most ``8 + j``
  of them are left. They leave by cycle ``8 + j``, B follows 30 cycles later and the slot is free
  in cycle ``39 + j``, which is within 36 + 4j for every ``j``.

Only the first eight bursts can meet a slot held by a store that is no longer charged, which is
why the round trip is charged once for all committed stores and not once per store. The budget
leaves 36 cycles for the stores themselves, so at most seven committed bursts are unfinished at a
time, and the oldest uncommitted store's burst is at most the eighth.

.. list-table:: Worst cases of the interrupt bound
   :header-rows: 1

   * - Case
     - Charged
     - Walk from the abort
   * - A committed LMUL 8 ``vle32.v`` whose reads left just before the abort, with a chained LMUL 8
       ``vfmacc.vv`` behind it
     - 48 + 22 = 70, and nothing else fits
     - The R beats come in cycles 30 to 45, the load writes its last EG by 47 and the FMA its last
       EG about 7 cycles later, so ``quiesced_o`` rises by about 60 against the bound of 76
   * - Seven committed aligned one-EG stores, with the eight write slots held by finished stores
       whose beats fill the write-data buffer
     - 36 + 7 x 5 = 71
     - The AW of burst ``j`` leaves by cycle ``39 + j``, so the seventh store's beat leaves by 47
       and ``quiesced_o`` rises by about 53 against the bound of 77
   * - As above, with an LMUL 8 ``vse32.v`` across a page as the oldest uncommitted tag (its 25 does
       not fit)
     - 71
     - Its first burst is the eighth, and its AW leaves by 47. The abort pads the rest of that
       burst, at most 16 beats with no data to wait for, so the store stops by 63 and
       ``quiesced_o`` rises by about 69

``top:intr_store_run`` builds cases like the last two rows, with B answering 30 cycles after
WLAST and all eight writes outstanding, and measures at most 44 cycles from ``abort_req_i`` to
``quiesced_o`` over its 40 aborts. It does not force the write-data buffer to be full at the
abort, so it does not reach the walks above.

Signals to the units
~~~~~~~~~~~~~~~~~~~~

Everything commit sends to the units leaves a register, so no path from the window, the commit
decision or the core's ``commit_ready_i`` reaches a unit in the same cycle. Commit forms write
permission and the abort from the next state of its window, which gives the registers the values
that the current window would give, with no cycle lost in a chain.

.. list-table:: Commit outputs to the units
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``kill_o``
     - One bit per tag position, high for one cycle after a flush decision
   * - ``wr_perm_o``
     - One bit per tag position, high for committed tags and the oldest uncommitted tag
   * - ``head_tag_o``
     - Oldest tag in the window, the reference for age compares
   * - ``abort_o``, ``abort_tag_o``
     - During an interrupt, the oldest uncommitted tag, until its done report arrives
   * - ``ld_err_ans_o``
     - Answer to a load error report, in the cycle after the report

A flush names the oldest tag it kills: the oldest uncommitted tag on an exception, and the tag
behind it on an interrupt. ``kill_o`` is the decode of that flush by age against the head. It
holds every position from the flush tag up to the youngest tag dispatched, including a tag
dispatched in the cycle of the flush decision. For example, when ``vle32.v v1`` (tag 5) is
answered with a fault in cycle e while decode dispatches ``vadd.vv v2,v2,v3`` as tag 6 in the
same cycle, ``kill_o`` in cycle e + 1 holds tags 5 and 6. The vadd sits in its unit's input queue
by then and is dropped there. Dispatch is closed in cycle e + 1, because a flush holds the free
tag low, so no micro-op reaches a unit in the cycle its tag is killed, and decode drops the
instruction behind the vadd. The scoreboard and the units' input queues rely on this, because
they take a dispatch ahead of a kill of the same position.

The units take the decoded vector and never compare ages themselves. Positions past the youngest
dispatched tag are left out of the decode, because no uncommitted tag sits there.

Load bus errors
~~~~~~~~~~~~~~~

Only commit decides whether an AXI read error on a load is precise, because the LSU sees
committed state a cycle late. The LSU reports the errored element on ``ld_err_i`` (tag, element,
``tval``, response and physical address) four cycles after the R beat, whatever its writeback
is doing, and holds that EG until the answer is in. Commit looks at its own window in the cycle
the report arrives and answers in the next cycle.

- If the tag has not committed, the answer is precise. The tag cannot commit before its done
  report from the report cycle on, a commit of it in that same cycle included. The LSU writes the
  elements below the reported one and nothing at or past it, and reports the tag done. Commit
  then raises a load access fault (cause 5) at that element with the reported ``tval`` when the
  tag is the oldest uncommitted tag, unless the done report carries an exception or an interrupt
  stop of its own. A fault-only-first load whose failing element is not element 0 reports a
  trimmed ``vl`` instead, and it commits with that ``vl`` and raises no fault (interface
  specification, AXI4 usage).
- If the tag has committed, the answer is imprecise. The syndrome CSR latches the error,
  ``bus_err_irq_o`` rises and the LSU writes the data as returned.

Every report gets exactly one answer, and the tag gets exactly one commit response whatever the
cycle of the error relative to its commit. A report on a tag that has already been killed is
answered precise, and the LSU drops the tag anyway. Write errors reach the syndrome from the
memory interface, and a write error wins a tie with an imprecise load error. Read errors of
strided, indexed and segment loads are raised by the element path itself as precise access
faults, because those loads commit only when they finish.

Memory
------

The LSU takes memory micro-ops in order into the 8-entry pre-translation queue. It translates
ahead of execution with up to four requests outstanding, so unit-stride instructions commit early.
A unit-stride access touches at most two pages, because a whole register group is at most 512
bytes. Masked-off elements are never translated or accessed, and a page whose elements are all
masked off cannot fault.

The queue itself is ``bv_lsu_ptq``. It holds the entries and five pointers that walk them in
program order: the translation pointer, the ready pointer (which applies the ordering rules and
sends the safe report), the load and store issue pointers and the writeback pointer. The engines
report their progress to the queue, and completions are reported from its head. When commit kills
the youngest entries, every pointer is pulled back into the survivors. The decisions of the
pointers sit beside the engines they feed. ``bv_lsu_access`` holds the translation pointer with its
mask check and the load issue pointer with the read burst generator, ``bv_lsu_wb_ctrl`` the
writeback pointer with the writeback engine and the register write port, and ``bv_lsu_st_ctrl``
the store issue pointer with the store sequencer and the store completion queue. ``bv_lsu`` joins
them with the element path and ``bv_lsu_query``, which holds the scoreboard question, the
register read requests and the read progress.

Unit-stride loads and stores, whole-register and mask accesses move one EG per cycle as INCR
bursts of 32-byte beats that never cross a page. A shifter realigns data between memory and
register byte order, so a misaligned base costs one extra beat.

Before an entry of a masked access is translated, the translation pointer checks ``v0`` for the
first active element of each page, so that a page with no active element is never asked for. The
check is a prefix OR over the mask bits, which gives the lowest active element as a one-hot
vector, and one OR tree per index bit, so its depth grows with the logarithm of VLEN.

The LSU's scoreboard question leaves a register in ``bv_lsu_query``, which picks the oldest
querier's question for the next cycle. The writeback engine and the store sequencer form that
question themselves: the first EG of an access that starts, else the next EG not yet cleared, at
most three ahead of the engine's next write or one ahead of the sequencer's next read. An ok answer stays true for its tag, because only older
tags can block it and they only move on, so each of them keeps a permission pointer and needs one
question per EG, and a stream still moves one EG per cycle. The element load path forms the
question of its next register write in the same way, from the drain register as it will be in
the next cycle: the next field of the segment being drained, the first field of a segment or the
EG loaded into it, or the same write again if it was not answered ok. It keeps an ok answer while
it waits for the write port, so a segment load writes a field per cycle although each field of a
segment lies in another register group. The translation pointer and the element path's index,
``v0`` and store data reads present the question they wait on. It is asked in the next cycle and
answered if it is still the same, so their first answer comes a cycle later than it would from
the same cycle. The last eight ok answers to store data reads are kept and answer a repeated
question at once, so a segment store, which reads a field of another register group at every piece, asks
about each group only once (``unit:lsu`` measures 0.91 W beats per cycle for four
``vsseg3e16.v`` in a row, against 0.49 with only the last answer kept).

The LSU's register reads are formed from its registers and the scoreboard answer only. The store
sequencer requests the EG at its read pointer when that EG was cleared earlier or is cleared by
this cycle's answer. The element path requests its store data EG when the question is kept, or
when it was asked in the cycle before and the answer is ok, and its index EG when the question
register holds that read and the answer is ok. A store step that waits for AW or W room does
not request, and the element path does not want its next store data EG while its full write
stage waits for that room, so a store held by WREADY leaves the banks to younger readers. The
memory interface gives both rooms from its counter registers (the AW queue count and the
write-data buffer count), so they add no path from the AXI ports. Commit's abort and kill never
withdraw a request. They only decide whether the step takes its grant, so a grant can go unused
from the cycle of an abort or a kill until the step stops. Read progress counts only the reads that
were taken, because a younger writer may overwrite an EG once it counts as read. Only store data
answers are kept. The index read is requested from the question register, and a kept answer to
an index question would let the address generator take a grant meant for another EG. A ``v0``
question is answered once per access, so keeping it gains nothing.

A unit-stride store leaves its pre-translation entry as soon as it is translated and its ordering
waits are met. The store issue pointer then moves it into a 4-entry store queue in
``bv_lsu_st_ctrl``, which keeps what the store still needs: its tag, the page numbers, the byte
geometry and limits, ``vstart``, the fault found by translation and the byte range for the
ordering checks. The store pointer may take a store in the cycle the ready pointer clears it, and
the entry leaves the head in that cycle, so a stream of one-EG stores frees an entry every cycle.
The sequencer starts the store at the queue head once the store has write permission. Younger
loads check their range against the store queue as well as the completion queue, so the
overlap rule holds while the store waits there. Commit may kill stores still in the queue (they
are the youngest) and abort the oldest uncommitted one, which then ends without a beat and
reports ``vstart`` unchanged. Element-path stores, and stores with nothing to write, wait at the
store pointer until the queue and the sequencer are empty, so stores still leave in program
order.

A unit-stride store ends with the step of its last beat, and the next store starts in that cycle,
so back-to-back stores of n beats start n cycles apart. The last beat is still in the data stage
when the next store starts, so the data stage keeps its own copy of the byte offset, and the first
step of a store never takes the held-back group of the store before it. The end of the store
(normal, interrupted with the first element whose W beat was not sent, or a translation fault
past the first element) is reported from a register of the store path, and the queue's completion
register takes it ahead of a report from the queue head. ``unit:lsu`` and ``unit:lsu_stream``
check one W beat per cycle for streams of 1, 2 and 4-EG stores.

A read error on a unit-stride, whole-register or mask load is reported as soon as its beat
arrives, and only commit classifies it. The LROB takes each read burst's first beat within its
load from the AR (``ar_beat``), so for every errored beat of a live burst it can name the tag and
the beat of the load in the next cycle. ``bv_lsu_rd_err`` finds the load's queue entry in the
cycle after that and looks for the first active element with a byte in the beat. The next cycle
forms the element's address, and the report (``ld_err_o``) leaves a register four cycles after
the R beat. Commit answers in the next cycle
(``ld_err_ans_i``), and a precise answer is kept with the entry. The report never waits for the
writeback, so a load held uncommitted behind a long instruction gets its precise fault. For
example, a ``vle32.v`` behind an LMUL 8 ``vdivu.vv`` waits about 100 cycles for write permission,
and its writeback reaches the failing beat only then, long after the answer.

The writeback engine holds a failing beat while any report is on its way or its answer is one
cycle old, so the byte limit of its load is final before the beat moves. A precise answer lowers
that limit to the reported element, so the engine writes only the elements below it, takes the
remaining beats without writing them, and ends the load with a load access fault there (a
fault-only-first load past element 0 trims ``vl``). An imprecise answer lets the data be written
as returned. Bursts of one load can return out of order, so a later failing beat of a load is
reported again only when it lies below the beat reported before, and the lowest precise answer
wins. Failing beats with no active element are written as returned without a report.

LSU register writes
~~~~~~~~~~~~~~~~~~~

The writeback engine and the element path offer their EGs to ``bv_lsu_wport``, one writer per
cycle, with the data a cycle after the offer. The port asks the register file for the slot in
the cycle of the offer (``wr_req``), announces the EG from a register in the next cycle if the
slot was granted, and presents the data in the cycle after that. An offer that is not granted
waits in a queue of two EGs, which asks again from its head in every cycle ahead of new offers.
The writers see only whether the queue has room, which is a register, so no grant of the
register file reaches the engine, the element path or the scoreboard question in its own cycle.

Going through the queue, a load's write would land four cycles after its R handshake. When the
queue is empty, the engine therefore asks for the slot of the beat it takes next straight from
the LROB's registers, which take the beat at its R handshake. The memory interface shows the beat
at its output (``r_valid``) and the live beat right behind it (``r_next``, with its tag and error
bit). If this cycle's beat goes under an early grant, the engine asks for the beat behind it,
else for the output beat, which then waits a cycle at the output. The EG it completes must
already be cleared by the scoreboard. The grant comes back from a register in the next cycle,
the engine takes the beat and announces the EG, and the write follows. So the slot request of a
load's last beat leaves a register in the cycle after its R handshake, the announce in the next,
and the write lands three cycles after the handshake, while a stream of beats still writes one EG
per cycle.

Every request and announce of a load write carries ``full`` when the EG is written whole. The
early request takes it from the registered byte limits of the load, and a masked load counts as
partial. A queued offer takes it from its byte enables. Element-path writes always count as
partial. A reader of a partial write goes through the bank arbiter, which costs it a cycle but
is always safe.
The engine asks the scoreboard up to three EGs ahead of its next write, so a stream of beats
finds each EG cleared in time.

A queued write keeps its load from being reported done, so the scoreboard never marks an EG
written before its announce. A write whose tag is killed after its grant is still announced,
because the grant promised it, and writes with no byte enables. Only the faulting load itself can
be killed while it holds write permission, and its done report, which comes after its last
announce, precedes that kill, so every write of a load below its fault lands.

The store sequencer sends the AW of a burst as soon as it reaches the burst's first beat, without
waiting for the scoreboard answer or the read grant of that beat's data. Neither answer then
reaches the AW queue of the memory interface in the cycle it is given. An abort that arrives after
the AW and before the first beat sends the whole burst with no strobes, as for an abort inside a
burst.

Strided, indexed and segment accesses go through the element engine (``bv_lsu_elem``). Its
address generator (``bv_lsu_eagen``) walks the active elements of one access from ``vstart``, one
field per cycle. The address of a strided element is a running sum of the stride, and a resumed
access first forms ``base + vstart * stride`` by shift and add, one bit of ``vstart`` per cycle.
An indexed access reads its index group in order through the scoreboard like any other source,
into two EG buffers that take the EGs of even and odd position. The read of the next index EG is
sent as soon as the walk enters the current one, so at index EEW 64 (four indices per EG) the
walk never waits for an index after the first EG. The selected index is added to the base. A
field that crosses a beat is cut into two pieces, and every piece on a new page sends a
translation request, with up to four outstanding. Pieces wait in an 8-entry queue until their
translation returns.

The engine holds up to two loads. Once a load has sent its last read and its translations have
all returned, the load path takes the next strided, indexed or segment load, while it still
collects and writes the older load's beats. The younger load's reads queue behind the older load's
in the same 16-entry read list, so the 16 reads outstanding are shared by both. Its beats are
taken only after the older load has finished, and it writes its registers only then, because it
has no write permission while the older load is uncommitted. A store starts only when no load is
left in the engine, which the ordering rules already demand (a store waits for the last beat of
every older strided or indexed load). A flush takes the youngest tags, so a flushed older load
takes the younger one with it, and a younger load flushed alone is dropped from the read list once
the older one has finished.

The engine has two address generators, so the next access is walked and translated while the
current one still sends. They sit in ``bv_lsu_gen_pair``, which presents them by role (the access
in work and the one behind) and swaps the roles when the one behind takes over. While a load sends its reads, the other generator takes the queue entry
right behind it if that is an element-path load that has not begun, and walks it, reads its
indices and translates its pages. Its pieces wait in its own piece queue, and its translation
requests go out only in cycles when the current load sends none. The load takes over the load path
in the cycle the current load's last piece has left and its issued report goes out, if it is
ready (its ordering waits are met) or aborting, and its first read leaves in the next cycle. The
queue's pointers still see one access in the engine: the current one, or the load waiting in the
other generator once the current one has been reported issued, so the load issue pointer waits at
that load and never starts it a second time. Translation requests name the entry of the
generator that sent them, and a response goes to the generator that owns its entry. While an abort
is on, a waiting load takes over only if it is the aborted one, and then stops at once. A load
behind an aborted or faulting one is killed with the other younger tags.

Stores overlap in the same way. While a store runs its probe or access pass, the other generator
takes the entry behind it if that is an element-path store that has not begun, and runs its probe
pass. If the probe finds no fault, the same generator walks the store's access pass at once with
the translations the probe kept, and the pieces wait in its piece queue. The engine reports that
store as busy until its probe pass is over, so the store issue pointer waits for it.

The older store reports its end as soon as its last piece has been read from the register file
and no abort is on, which is one cycle before that piece's W beat when nothing stalls. The queue
and commit take four cycles to turn the report into write permission for the younger store (two
registers in the queue, two in commit). We cannot let it report earlier, because the store retires
soon after the report, and from then on nothing holds a younger writer off its source registers. After
the report the engine drains. It sends the last piece whatever comes, ignores aborts and kills of
the reported tag (which may already be in use again), and holds the store sequencer off the AW
port. The LSU does not report itself idle to commit while it drains, so ``quiesced_o`` waits for
that beat, and the store completion queue closes the store's count only with its last beat.

In the cycle the older store sends its last piece, the walked store takes the store path ahead of
its start. The store data path starts its access pass, asks the scoreboard about its first source
EG and reads it, but holds the first W beat. The store sequencer starts the store as usual once it
has write permission, and the first beat can leave in that same cycle. The completion queue counts
that beat for the new store. The example below is two ``vsse32.v`` in a row, with ``t`` the cycle
of the older store's last W beat.

.. list-table:: Hand-over between two element-path stores
   :header-rows: 1

   * - Cycle
     - Older store
     - Younger store
   * - t - 1
     - reads its last source EG and reports its end
     - pieces wait in its generator
   * - t
     - sends its last W beat
     - takes the store path
   * - t + 1
     - report reaches commit
     - asks the scoreboard about its first source EG
   * - t + 2
     - commits
     - reads that EG
   * - t + 3
     - sends its commit response
     - gets write permission, is started and sends its first W beat

The AW port is then idle for two cycles between the stores. A store that is ahead reports itself
as not busy, so the store sequencer can start it, or end it as interrupted at its own ``vstart``
when it is aborting, after which the engine drops it. A kill takes it like any other store. A
store whose probe faulted or was stopped is not walked ahead, and it starts from an idle engine as
before, with its access pass limited by the probe's first fault. A store that becomes aborting
during its probe pass stops it, and the store sequencer ends it as interrupted without the engine.

Between two strided loads in a row the AR port is idle for one cycle, with the TLB answering in 2
cycles, and indexed and segment loads the same. ``unit:lsu`` prints the rate of eight such loads
in a row (SEW 32, LMUL 4, 64 elements on one page, 64-bit offsets for the indexed ones, and
``vlseg3e16.v`` of 64 segments) as reads per cycle from the first AR to the last, and fails when
the AR port idles more than two cycles between two loads while a read ID is free. At the 30-cycle
latency of the kernel targets, 16 reads in flight cover only about half of the round trip. The
table gives the rates of the design steps in turn. The segment stream joined the testbench with
the last step, and its figure for the step before was taken once with a scratch copy of the
testbench.

.. list-table:: Element-path load streams in ``unit:lsu`` (reads per cycle)
   :header-rows: 1

   * - Stream
     - One load at a time
     - Index prefetch
     - Two loads in the engine
     - Next write question and look-ahead walk
   * - Strided, 8-cycle latency
     - 0.78
     - 0.78
     - 0.88
     - 0.96
   * - Indexed, 8-cycle latency
     - 0.58
     - 0.76
     - 0.85
     - 0.96
   * - Segment, 8-cycle latency
     - not measured
     - not measured
     - 0.50
     - 0.98
   * - Strided, 30-cycle latency
     - 0.41
     - 0.41
     - 0.48
     - 0.48
   * - Indexed, 30-cycle latency
     - 0.40
     - 0.41
     - 0.48
     - 0.48

With two generators, the probe pass of a third store can start only when the second store takes
the store path, and then runs beside the second store's access pass at one field per cycle. It
ends a few cycles after that pass for a strided store, the round trip of its first translation,
and 30 to 40 cycles after it for an indexed store, whose index reads wait behind the store data
and index reads of the access pass on the element path's one scoreboard question. In
``unit:lsu``, with B answering in 2 cycles and write permission handed on as late as
``bv_commit`` does it, the AW port idles 2, 5 and 5 cycles before the second, third and fourth
of four ``vsse32.v`` of 64 elements, 2, 35 and 42 cycles for four ``vsoxei32.v`` and 2, 2 and 2
for four ``vsseg3e16.v`` of 64 segments. The testbench fails when the second store of each stream
finds more than two idle cycles, when any gap reaches the length of a probe pass, or when no
store of the streams sends its first beat in the cycle it is started.

An abort of any instruction drops every translation then outstanding, so an access that is not
the one stopped by the abort would be left with pieces whose answers never come, and the next
answers would be paired with the wrong pieces. The queue handles this for unit-stride entries by
rewinding its translation pointer to the oldest entry that lost an answer. The address generator
keeps the page number of every request until it is answered, and once the abort is over it sends
the unanswered ones again, in their first order and ahead of any new page, so every piece still
gets its own translation.

For a load, ``bv_lsu_eld`` sends each piece as a one-beat read and remembers where its bytes go,
with up to 16 reads in flight. Returning beats are rotated into a collect buffer, which holds one
EG for a plain access and one segment (up to 64 bytes) for a segment access. The bytes of an
element count only once its last piece has arrived, so a fault, an abort or a bus error inside an
element, or inside a segment, leaves that element or segment unwritten. Once no read of the load
is left, the bytes of an open element are dropped, also when no complete element waits in the
buffer, as for an element that starts an EG and crosses into a page that faults. A drain register
then writes the EG, or the fields of the segment one per cycle, while the next one collects. Plain
accesses write their EGs in increasing order and chain like unit-stride loads. Segment accesses
publish their destination at completion.

For a store, ``bv_lsu_est`` first runs a probe pass over the same pieces, which only checks
translations, because no data write may leave before every page of the instruction is translated.
The address generator keeps the first eight translations that the probe pass takes. If those were
all of its new pages, the access pass takes them from there in the same order and sends no request
to the TLB, and otherwise it translates every page again. The access pass then runs the address
generator again, reads each source EG once through the scoreboard, rotates the field into place
and sends one AW and one W beat per piece. Indexed accesses always run in element order, which
satisfies both the ordered and unordered forms.

The memory interface allocates a free read ID and a contiguous run of LROB slots for each AR. R
beats land in their slots in any ID order, and the LSU consumes slots strictly in allocation order.
A beat for the head slot bypasses the LROB. The LROB is two one-port banks of 32 slots (even and
odd slots) behind ``bv_ram_1rw``, with a staging register for a write that collides with the read,
so it sustains one write and one read per cycle. The write-data buffer holds 16 beats in flops,
with data and strobes in separate arrays of at most 4,096 bits each.

Permutes and reductions
-----------------------

The mask and permute units each reach the register file through their own copy of
``bv_xlane_port``. The sequencer hands the port one step at a time with the EGs that step reads
and, when the step brings back a result, the EG it writes. The port takes the step into a request
register while it asks the scoreboard about it, and the bank requests leave in a later cycle from
that register and the registered answer. A request therefore never waits on the scoreboard's
check, or on another unit's grant, in the cycle it is raised. The answer can be held because a
read that the scoreboard allows stays allowed: older writers only move forward. A second register
takes the next step while the held one waits for a bank, and the unit may hand over a step
whenever that register is empty. The handshake is then a register, and a bank grant decides only
which of the two registers the new step enters. The port returns the step with its operands two
cycles after its last bank grant.

The write side asks one write question per cycle, from registers. While a step's operands arrive,
the port asks for the EG that step will write, and a reduction names its result a cycle before
it is ready in the same way. A result whose question was answered ok requests its bank's write
port in the cycle it returns, announces in the next cycle and writes in the one after. A result
that is not yet allowed, or that came without a question (a ``vcompress`` EG), waits in a
four-entry write queue. The entries at the head of the queue that may write are counted, the
question goes to the first entry behind them, and the head requests the port. A write that is
allowed stays allowed, because older readers and writers only move forward. A request that loses
its port is asked again in the next cycle, and a granted one is announced even if its tag is
killed in between, with no byte enables in its data cycle.

Each unit holds up to eight instructions in contexts. Dispatch writes two pending slots in front
of them (``bv_xlane_intake``, shared by both units), and the unit is ready for dispatch while the
second slot is empty, so the ready signal is a register and does not wait on the step handshake.
An instruction moves from the first pending slot into a context when the one before it has
issued its last step, and leaves the context when its last write has happened and it has
reported. That takes eight cycles for a one-EG instruction, so eight contexts let a stream of
one-EG instructions run at one EG per cycle when the scoreboard and the banks never refuse.

A mask logic step reads the old destination EG only where ``vstart`` or ``vl`` cuts a byte of
it, because the byte enables of the write keep every other old bit. A ``vmsbf``, ``vmsif`` or
``vmsof`` step reads it also when the instruction is masked. A one-EG mask logic instruction with
byte-aligned ``vstart`` and ``vl`` therefore reads two EGs, and its step waits for a bank only
when both sources sit in one bank or an older read holds one of them.

One mask EG of ``viota`` covers 8 << ``vsew`` destination EGs (8 at SEW 8, and from SEW 16 on every
EG of the group). The unit reads it in the first of those steps and keeps it in a register for the
rest. Reading it again on every step would take its bank in every cycle of the instruction, and a
consumer chained behind ``viota.m v8,v1`` whose own source sits in that bank would wait until the
last step. For example, at SEW 32 and LMUL 8 the 16 steps read ``v1`` once.

Slides keep the previous source EG in a register, so each source EG is read once and a slide
moves one EG per cycle. The first step reads both EGs of its window, the lower one through the
old-vd slot, so a one-EG slide is a single step. A source EG that no written element takes from
is not read. That is the EG below the group for ``vslideup``, and the upper EG of the last step of
``vslidedown`` when every element below ``vl`` comes from the lower one (always so for
``vslide1down``, whose last element is the scalar). ``vslidedown`` reads past VLMAX as zero.

``vrgather`` and ``vrgatherei16`` read the whole index group and publish their destination at
completion. For each destination EG the unit reads the index EG, then for each source EG that
any index of it selects it reads that source EG and merges the selected bytes through a byte
crossbar. Each index is split as it is loaded into the source EG it falls in and the element
inside that EG, so a source step compares only the EG number, and every destination byte picks
one of the bytes of the source EG. Out-of-range indices give zero.

``vcompress`` turns the mask bits of a source EG into a keep flag per byte and moves every kept
byte down by the number of dropped bytes below it. The move is made in five steps of 1, 2, 4, 8
and 16 bytes, each byte taking the step whose bit is set in its own distance. The distance never
decreases from one kept byte to the next and grows by less than the bytes between them, so two
kept bytes never land on one place in any step. The packed bytes are appended at the running
fill of a one-EG window, and every EG that fills up is written. The destination EGs are written
in increasing order, so the scoreboard counts each one written at its announce and a consumer
chains on them EG by EG. The tail EGs that no kept element reaches are published when the
instruction finishes. Like ``viota``, a compress reads the mask EG of ``vs1`` once, in the first
of the 8 << ``vsew`` source steps it serves, and holds it for the others.

All datapaths of the permute unit take the active elements of a step from one ``v0`` slice of that
step's EG, and turn ``vstart``, ``vl`` and the slide offset into element masks by one compare of
the EG index and a thermometer decode, never by a compare per element. Integer reductions combine
elements on a partitioned adder. Each 64-bit word is added as 72 bits with a spare bit above every
byte, which passes the carry on inside an element and stops it at an element boundary. The minimum
and maximum reductions subtract on the same adder and read the borrow of each element from the
spare bit above its top byte. The butterfly fold and the final combine with ``vs1[0]`` share a
second such adder.

Integer reductions and ``vfredusum`` and ``vfwredusum`` use a fixed order, which the checker
reproduces exactly. Inactive elements (masked off or past ``vl``) are replaced by the identity of
the operation, which for the FP sum is -0.0, or +0.0 when rounding down. When ``vl`` is
nonzero but no element is active, every FP reduction writes ``vs1[0]`` unchanged into ``vd[0]``
and raises no flag, as Spike does. The source EGs are first added element by element into one
EG-wide accumulator in EG order. The accumulator's elements are then combined by a log-step
butterfly: at each step with half-width ``h`` (``h`` = E/2, E/4, ..., 1, where E is the number of elements per EG), element ``i`` becomes ``acc[i] + acc[i + h]``
for ``i < h``. Finally the result is ``acc[0] + vs1[0]``. Spike sums in element order, so for
these two instructions the checker takes its expected value from this order, never from Spike.
``vfredosum`` and ``vfwredosum`` add the active elements one at a time in element order.

The FP reductions run in ``bv_perm_fred`` on one reduction adder slice per 64-bit word of an EG
(``bv_fred_add``, three cycles, one binary64 or two binary32 operations per slice). The first
source EG is copied into the accumulator, and every later one is added to it in all slices at
once. ``vfwredusum`` widens each source EG into two binary64 halves and adds the low half, then
the high half. Each fold level of the butterfly is one add across the slices whose elements are
below the half-width, with the other lanes fed the identity so that they raise no flag. The last
add takes ``vs1[0]``. ``vfredmin`` and ``vfredmax`` use the same order with the canonical NaN as
identity, which minimumNumber and maximumNumber pass over, so their result and flags equal those
of the element order. The ordered sums keep one accumulator element and skip inactive elements
without an add.

Every add depends on the one before it, so the datapath issues one add every three cycles and
bypasses each result into the next add. It holds one source EG and asks for the next one only
once the held EG has gone into the adder, which keeps the port pipeline full without a larger
buffer. The ``fflags`` of every add (and NV from widening a signaling NaN) are ORed and reported
with completion, and they are cleared when the reduction leaves the unit, so a later reduction
with ``vl`` 0 reports none. An unordered sum of LMUL 8 at SEW 32 takes 15 accumulator adds, three fold levels and
the final add, so about 57 cycles after its first source EG arrives. A widening sum doubles the
accumulator adds.

Pipelines and budgets
---------------------

The clock target is 400 MHz on ASAP7, 2,500 ps at the slow corner. A 32-bit add stage costs
about 1.1 ns and a 16 x 16 multiply about 1.5 ns at that corner. The ALU stage holds one 64-bit
SIMD add or compare with its result multiplexer, or the ``vnclip`` shift, round and saturate.
``vnclip`` at SEW 32 is estimated at 2.3 to 2.5 ns, so the widening and narrowing shuffles sit in
the operand stage, not in the ALU stage.

The ALU stage does not decode its operation either. Besides the control of the step it issues,
the ALU sequencer presents the control of the step that will be at the head of its operand buffer
in the next cycle, and each lane registers that step's decoded controls (result select, adder,
shifter and rounding settings, working width) and its scalar broadcast at SEW. The stage then
starts from those flops and from the buffer's head, and the read-to-write latency stays one
cycle. A step pushed into the buffer cannot issue in the next cycle, so a stale entry decoded in
its place is never used, and an assertion in the lane checks every issued step against what was
decoded.

The pipeline registers of the multiplier and the FMA are placed where the fewest bits are live
within each stage's delay budget, the method of the study of packed-SIMD functional unit
synthesis (section 3.2.3). The same study's extend, arithmetic, shift and extract-with-saturation
chain, with one multiplier serving n operands of b/n bits, is the shape of the SEW-partitioned
multiplier and of the shared rounding and saturation block behind ``vsmul``, ``vssra`` and
``vnclip``. The counts below are flop bits per lane.

.. list-table:: Multiplier cuts (``bv_mul_lane``)
   :header-rows: 1

   * - Cut
     - Position
     - Live bits
   * - 1
     - After radix-4 Booth partial products and eight levels of 3:2 compressors (34 rows down to 2)
     - 329 (two tree rows of 128 and 122 bits, 64-bit addend, 14 control, valid)
   * - 2
     - After the 3:2 level that adds the addend or the ``vsmul`` rounding row
     - 270 (two rows of 255 bits, 14 control, valid)
   * - 3
     - Result, after the 128-bit partitioned carry-propagate add, selection and saturation
     - 66 (64 data, ``vxsat``, valid)

Cutting stage 1 earlier would keep more bits: 3,308 before compression, 645 after five levels
and 407 after seven.

Each FMA core (``bv_fma_core``) is three stage modules in a row: ``bv_fma_front`` ends at cut 1,
``bv_fma_sum`` holds cuts 2 and 3, and ``bv_fma_round`` holds cuts 4 and 5.

The FPU sequencer decides to issue late in the cycle, because the decision waits for the write
slot grant. The stage 1 data registers of the FMA cores, the converters and the single-cycle
operations therefore load on the operation decode and the active bits alone, and the issue
valid drives only the valid flops. A register that loads without an issue is never read,
because the next stage loads only behind a valid.

.. list-table:: FMA cuts (``bv_fma_core``), binary64 and binary32
   :header-rows: 1

   * - Cut
     - Position
     - binary64
     - binary32
   * - 1
     - After unpack, Booth and tree, with the exponent difference
     - 304
     - 157
   * - 2
     - After addend alignment and merge into sum and carry rows
     - 358
     - 181
   * - 3
     - After the add with leading-zero anticipation
     - 199
     - 108
   * - 4
     - After normalization (56-bit window, sticky, exponent)
     - 85
     - 53
   * - 5
     - Output with flags
     - 70
     - 38

A cut right after the raw Booth rows would keep about 1,511 bits at binary64.

The permute unit sums, and takes minima and maxima of, FP elements through ``bv_fred_add``, one
64-bit slice per word of an EG. A slice holds one binary64 core and two binary32 cores of
``bv_fred_core``, and ``dbl_i`` selects which of them take the pair. It accepts a pair every cycle
and answers three cycles later. Stage 1 orders the operands by exponent, aligns the smaller
significand to guard, round and sticky bits and adds. Stage 2 counts leading zeros and
normalizes, stopping at exponent 1 for a subnormal result. Stage 3 rounds and sets the flags.
``vfmin`` and ``vfmax`` reductions pick their operand in stage 1 and pass it through the adder
with a zero addend, which is exact. A sum that lands in the subnormal range is always exact, so
the adder never raises underflow. For the widening sums, ``bv_fred_widen`` converts each
binary32 element to binary64 on its way in, without a register.

.. list-table:: Reduction adder cuts (``bv_fred_core``), binary64 and binary32
   :header-rows: 1

   * - Cut
     - Position
     - binary64
     - binary32
   * - 1
     - After alignment and the compound add, as a magnitude with sign and exponent
     - 78
     - 46
   * - 2
     - After the leading-zero count and normalizing shift, as exponent field, fraction, guard and sticky
     - 77
     - 45
   * - 3
     - Output with flags
     - 70
     - 38

A cut right after the alignment would keep 131 bits at binary64, because both significands are
still separate. A cut after the leading-zero count, before the shift, would keep 85.

The table below gives the cycle of each step of a chained hop, counted from the producer's
announce cycle A (the producer writes in A + 1).

.. list-table:: Chained hop timing
   :header-rows: 1

   * - Consumer
     - Query and read grant
     - Read data
     - Issue
     - Announce
     - Write
   * - ALU
     - A
     - A + 1
     - A + 2
     - A + 2
     - A + 3
   * - Multiplier
     - A
     - A + 1
     - A + 2
     - A + 4
     - A + 5
   * - FMA
     - A
     - A + 1
     - A + 2
     - A + 6
     - A + 7

The FMA read-to-read loop of a dependent accumulation is therefore six cycles. The same-cycle
bypass covers the registered announces, those of the fixed pipelines and of the divider, LSU,
mask and permute writes requested a cycle ahead, so a consumer of any of them follows the table.
A divider EG spends one cycle between its write request and its announce. The read data of a hop from the ALU or the
multiplier comes from the producer's write bus when the write is full, and from the bank
otherwise, with the same timing.

Kernel A is ``vle32.v v0,(a0)``, ``vmul.vv v8,v0,v4``, ``vadd.vv v16,v16,v8``,
``vse32.v v16,(a1)`` at SEW 32, LMUL 4 and ``vl`` 64 (8 EGs), with aligned addresses. From the R
handshake of the load's last beat the planned walk is: one cycle for the LROB bypass and
realignment, one for the register write (read through by the multiplier), three multiply stages,
one write (read through by the ALU), one ALU stage, one write (read through by the store), one
cycle of store realignment into the write-data buffer and one for the W beat. That is 10 cycles
against the limit of 12 to the WLAST handshake.

Before the rule at the unit boundaries, ``top:kernel_a`` measured 11 cycles. With the last R
handshake in cycle R, the chain ran as follows.

.. list-table:: Kernel A, last element group
   :header-rows: 1

   * - Cycle
     - Step
   * - R + 1
     - The LSU announces ``v0`` EG 7 (the LROB bypass register holds the beat) and the multiplier
       reads it through the bank
   * - R + 3
     - The multiplier issues EG 7
   * - R + 5
     - The multiplier announces ``v8`` EG 7 and the ALU reads it from the multiplier's write bus
   * - R + 7
     - The ALU issues and announces ``v16`` EG 7
   * - R + 9
     - The store reads ``v16`` EG 7
   * - R + 11
     - WLAST handshake

Two cycles are lost after the ALU. The store cannot query the scoreboard while the load
writeback holds the LSU's one query slot, so it starts two cycles after the ALU's first
announce and then moves at one EG per cycle, the ALU's own rate. The LSU announce comes a cycle
after the beat, as the table shows. Before forwarding, the multiplier's reads of ``v0`` EGs 4
to 7 met the ALU's reads of ``v8`` EGs 0 to 3 on the same banks, the ALU's writes of ``v16`` met
the multiplier's writes of ``v8`` twice, and the store lost to the ALU's reads twice, which gave
13 cycles.

While the LSU's announce was still granted in its own cycle, it counted as written only from
the next cycle, so the multiplier's read of ``v0`` EG 7 moved a cycle later and
``top:kernel_a`` measured 12 cycles, exactly the limit. The multiplier's and the ALU's announces
leave registers and keep their hops. The LSU now requests its write slot from the R handshake of
the bypassed beat (LSU register writes, under Memory), so its announce is registered, counts in
its own cycle, and leaves with the beat in cycle R + 1 as in the table above. Under the
registered read protocol the slot request moved a cycle later, to the LROB's registers, and
``unit:lsu`` measures the write of a load's last EG three cycles after its R handshake. With the LSU's
requested writes, the store queue and the element path's own querier, ``top:kernel_a`` measures
9 cycles. That chain has not been walked cycle by cycle, so which of the two cycles lost after
the ALU were regained is not written down here.

Kernel B is the loop ``vle32.v v8,(a0)``, ``vfmacc.vf v16,fa0,v8``, with ``a0`` advanced by 256
bytes, at SEW 32, LMUL 4 and ``vl`` 64 (8 EGs per instruction) for 64 iterations, with a fixed
30-cycle memory latency and a 2-cycle TLB. It must issue 0.9 FMA EGs per cycle. Loads of later
iterations send their reads while uncommitted, so about four iterations of loads are in flight.
The accumulator chain on ``v16`` needs the FMA read-to-write loop (read, five stages, write: six
cycles) to fit inside the eight EGs of one instruction, which leaves two cycles of slack. The FPU input queue holds six micro-ops, so dispatch can run ahead to the loads of later
iterations while earlier ``vfmacc`` instructions wait for their data.

Timing at the unit boundaries
-----------------------------

The datapath units meet the 2,500 ps cycle when they are synthesized alone. The first
whole-design runs missed it by up to 2.5 ns because of one cycle that crossed four units:
commit's abort tag, a unit's scoreboard question, the LSU's bank write grant, the scoreboard a
second time (where the granted LSU write counted as written for every other reader) and the
register-file read arbiter. Every path between units therefore follows one rule.

* Everything commit sends to the units (abort, flush, write permission and head tag) leaves a
  register of commit.
* A unit's scoreboard question (tag, EGs and uses) leaves a register of that unit, so a unit
  forms the next cycle's question in the current one.
* The scoreboard counts an EG as written in the current cycle only for announces that leave a
  register of their writer. A fixed-latency pipeline registers its announce one stage early, and
  a kill that arrives in the announce cycle does not withdraw it (the write then carries no byte
  enables, and every reader of it is younger and killed too). A
  variable-latency writer (the LSU, the dividers, the mask and permute units) wins its bank write
  port one cycle before its announce, so the announce is a registered write that has already
  been granted.
* No grant or answer of one unit feeds the answer of another unit in the same cycle. The one
  path between units that stays inside a cycle is the question register, the scoreboard answer,
  the unit's read request, the bank read arbiter and the grant register. The read data comes from
  the bank in the next cycle with the write-through, as before.

Each stage is cut to about 2,250 ps before placement, which leaves a tenth of the cycle for
wires. Where the rule costs a cycle in a chain, the producer announces a cycle earlier instead.
For example, the LSU asks for its write port from the LROB registers that take a beat at its R
handshake, in the cycle after the handshake, and a writer that loses its port parks
its data in the bank's write buffer and keeps its announce. The dividers, the LSU and the mask
and permute units all follow the rule.

The grant of the bank read arbiter and the scoreboard's answer arrive late in the cycle, after the
chain above. A unit therefore forms every candidate for its next question and next state from
its registers (the next step, the same step again, the first step of the next micro-op, a
starting store), and the grant and the answer only pick among them in the last multiplexer. No
adder or comparator follows them. The sequencer fronts of the ALU, multiplier and FPU, the
cross-lane port's write queue and the LSU's queue pointers, store sequencer and question
register are built this way. The scoreboard compares a reader's EGs against each registered
announce directly, and decides which of two tags is older from the side of the head each one is
on, so its answer is a flat AND-OR of the hazards.

A flush names the oldest tag it kills, and commit sends its decode by age against the window
head from a register, so every tag at or younger than the flush tag is killed, including a
micro-op dispatched in the cycle of the fault. A kill set taken from the valid entries of
commit's window would miss that micro-op (see Signals to the units, under Commit, traps and interrupts).

Only commit decides whether an AXI read error on a load is precise. The LSU reports the element
with its tag and holds that EG, and commit answers from its own state in the cycle the report
arrives, because the LSU's registered view of which tags are committed is a cycle old.

RAMs, reset and clocking
------------------------

The register-file banks (16 x 64 with byte enables, 1R1W) are flops behind ``bv_ram_1r1w``. The
LROB banks map to ASAP7 ``fakeram7_64x256`` macros behind ``bv_ram_1rw``, each with its upper half
unused, because ASAP7 has no 32-deep macro. The estimate tables of ``vfrec7`` and ``vfrsqrt7`` are
constant tables generated from a Spike sweep and committed with their generator. Nothing else
exceeds 4,096 bits.

There is one clock and one reset. The reset is asserted asynchronously and released through
``bv_rst_sync``. All control state is reset. Data registers are not, and no logic relies on an
initial value.

The output of ``bv_rst_sync`` is the AND of its second stage and ``rst_ni``. In silicon the
stages clear on the reset level, so the gate changes nothing, and no rise of ``rst_ni`` passes it
because the second stage is still low then. In simulation a reset that is already low at time
zero has no falling edge, and without the gate the stages would keep random initial values up to
the first clock edge. The units would then run one edge unreset, and their assertions would see
that edge as a normal cycle.

The synchronized reset reaches only asynchronous clear and set pins, which ``make elab`` checks
on the flattened design. A unit whose handshake must stay closed in reset gates it on a register
instead (``reset_done_q``), which the reset clears and the first clock edge after it sets. There
is one such register in ``bv_issue``, ``bv_lsu`` (for its queue's intake and the translation
port), ``bv_mem_if``, the intake of ``bv_mask`` and of ``bv_perm``, and the FP divider of each
lane. The ports therefore open one cycle after the unit leaves reset.

Synthesis and timing
--------------------

``make synth`` elaborates the default build once with Yosys (``read_slang``) and writes one
RTLIL checkpoint per unit and one for the top, in which the units are black boxes. Every unit is
then synthesized alone to the ASAP7 RVT cells and the LROB macros, ``SYN_JOBS`` Yosys runs at a
time, and the four lanes share one module and one run. A unit named in ``SYN_SPLIT`` is
synthesized as pieces instead: each of its submodules in a run of its own, and the unit's own
logic with the submodules as black boxes. ABC did not finish ``bv_perm`` whole in 90 minutes,
and the lane (about 129,000 cells) is laid out in pieces, so ``SYN_SPLIT`` is ``bv_perm bv_lane``
by default. Adding ``bv_lsu`` gives the cell counts of the LSU's layout pieces, but the paths
through the LSU then lose the optimization across its submodules, which cost about 360 ps on
the worst path in one run. ABC's SAT sweep is left out for the modules of ``SYN_NO_SWEEP``
(``bv_perm_gather``), whose byte crossbars it did not finish in 35 minutes.

OpenSTA reads all the netlists, links ``bv_vpu`` and times it as one design at the slow corner
against the 2,500 ps clock, so a path that crosses units or pieces is timed whole and is charged
to the unit of its endpoint, and to its piece as well. Inputs and outputs carry 750 ps of
external delay. Inputs change no earlier than 50 ps after the edge, and outputs must hold for
50 ps after it. Before placement the asynchronous clear and set pins are left out, because the
reset and clock nets are still unbuffered, so recovery, removal and clock skew are left to the
layout run. No path from ``rst_ni`` is timed, because its rise reaches the units only through
the synchronizer's two stages. Every data path is timed, the one between those stages included,
and the synchronizer has its own row in the report.
The report (``build/syn/bv_vpu_timing.rpt``) gives for every unit and piece its endpoints, the
failing ones, the worst slack, and the worst path with its cell count and the units it passes
through, followed by the 20 worst paths in full. The target fails when a Yosys run stops, a
module has no netlist (it would otherwise be linked as a black box and its paths dropped), a
unit has no timed endpoint, or any slack is negative. ``make synth SYN_TOP=<unit>`` runs one
unit alone, grouped by its submodule instances.

The layout SDC gives every piece its ``rst_ni`` 750 ps after the edge, so the top's reset
distribution must meet that. In the linked design its net loads every asynchronous pin and has no
buffer yet, so ``make synth`` times it on the top's glue netlist alone, with the units as black
boxes and the net loaded by one ``BUFx2`` input per unit pin. The arrival at every unit's
``rst_ni`` is reported in ``build/syn/bv_vpu_reset.rpt``, and the target fails when a pin misses
750 ps or a unit's pin is not found on the synchronized reset. Only this latest arrival is
checked, at the slow corner. The earliest, which the layout SDC puts at 50 ps, is not.

``make pnr`` takes the design through the stock OpenROAD flow in pieces, from one config
(``pnr/config.mk``) and one SDC (``pnr/bv_pnr.sdc``). Detailed routing of a piece of 30,000 cells
peaks near 10 GB, and that of the FMA lane (56,000 cells) at 17 GB on 8 threads, so the pieces
run one after the other on 4 cores, the largest first. Every unit is laid out in one of three ways:

* Whole, at full size: ``bv_issue``, ``bv_commit``, ``bv_scoreboard``, ``bv_mask``,
  ``bv_mem_if``, ``bv_alu``, ``bv_mdu``, ``bv_fpu`` and the top's reset synchronizer
  (``bv_rst_sync``). The LROB's two ``fakeram7_64x256`` macros are placed by the flow's macro
  placer inside ``bv_mem_if``.
* As its parts, at full size: the lane as its ALU, multiplier, divider, FMA and FP divide
  datapaths and one register-file bank (the lane has no logic of its own), and the LSU as its
  queue, access (translation, AR and mask), writeback, element, store and question blocks.
* Whole, at the reduced build's size: ``bv_vrf`` (about 84,000 cells there, 155,000 at full
  size) and ``bv_perm`` (74,000 cells there), with their own logic. The full-size FP reduction,
  gather, reduction and slide datapaths of ``bv_perm`` are laid out as parts as well.

The LSU at the reduced size is still about 160,000 cells, so its own logic in ``bv_lsu`` (the
selection of queue entries for the element path, the merge of the element path's and the
sequencers' AR, AW and W onto the memory port, and the register that marks the first edge after
reset) is the one part of the design that no layout takes. The register file places its 7,432
pins at the reduced size one track apart, because the die's edge does not hold them at the
default spacing of two tracks, and the reset synchronizer has a fixed die of 30 by 30 um.
Setup is repaired to 50 ps above zero before routing, to leave room for the difference between
the global route's estimate and the extracted parasitics.

The per-unit results of the whole design are in the README. The table below is from the two
control units synthesized alone (``make synth SYN_TOP=<unit>``).

.. list-table:: Worst setup slack at the slow corner, 2,500 ps, before placement
   :header-rows: 1

   * - Unit
     - Worst slack
     - Worst path
   * - ``bv_issue``
     - 530 ps
     - instruction queue read pointer through decode to the commit payload register
   * - ``bv_commit``
     - 703 ps
     - abort tag through the commit decision to the bus-error syndrome
   * - ``bv_commit``, stop bus
     - 704 ps
     - unit done report (input, 750 ps) through the oldest-report selection to the tval entry
