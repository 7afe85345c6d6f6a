Brayton-VPU interface specification
===================================

Brayton-VPU sits beside one RV64 core. The core sends every vector instruction and every vector
CSR instruction through the issue port, in program order and non-speculatively, together with the
scalar operands it read. The unit answers each instruction that reaches commit with one commit
response, in program order, and later sends one completion report for each committed instruction
once all of its writes are done. The unit translates addresses through the core's TLB on the
translation port and reaches memory through its own AXI4 manager port.

This document gives everything that can be seen at the ports and in the CSRs. Where two requests
can meet on one address or resource, it gives the outcome or says that the order is free.

Configuration
-------------

The unit is built from one configuration struct, ``bv_cfg_t`` in ``bv_pkg``. Two configurations
are shipped.

.. list-table::
   :header-rows: 1

   * - Field
     - Default build (``bv_vpu``)
     - Reduced build (``bv_vpu_reduced``)
   * - VLEN
     - 512
     - 128
   * - Lanes (64 bits each), DLEN
     - 4, 256
     - 2, 128
   * - Element groups (EGs) per register
     - 2
     - 1
   * - Commit window (tags)
     - 16
     - 16
   * - Instruction queue
     - 8
     - 8
   * - Pre-translation queue
     - 8
     - 8
   * - Load reorder buffer (beats)
     - 64
     - 64
   * - AXI reads / writes outstanding
     - 16 / 8
     - 16 / 8
   * - Translation requests outstanding
     - 4
     - 4
   * - AXI data width
     - 256
     - 128
   * - ELEN, supported SEW
     - 64, 8 to 64
     - 64, 8 to 64

The unit implements RVV 1.0 with ELEN 64 and VLEN as above. Floating point covers binary32 and
binary64. Tail-agnostic and mask-agnostic elements are always left undisturbed, which RVV 1.0
permits, so a testbench can compare agnostic elements exactly.

Top-level ports
---------------

All ports are synchronous to ``clk_i``. Every valid/ready pair follows the AXI rule: a transfer
happens in a cycle where both are high, and a valid, once raised, stays high with its payload
stable until the transfer. There is one exception. The core may drop ``issue_valid_i`` without a
transfer in the cycle it takes an exception or interrupted response, and while ``abort_req_i`` is
high, because the instruction it was offering has been flushed.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - Core clock
   * - ``rst_ni``
     - in
     - 1
     - Active-low reset, asserted asynchronously, released through an internal two-stage synchronizer
   * - ``issue_valid_i`` / ``issue_ready_o``
     - in / out
     - 1 / 1
     - Issue handshake
   * - ``issue_req_i``
     - in
     - ``bv_issue_req_t``
     - Instruction and scalar operands (table below)
   * - ``commit_valid_o`` / ``commit_ready_i``
     - out / in
     - 1 / 1
     - Commit response handshake
   * - ``commit_rsp_o``
     - out
     - ``bv_commit_rsp_t``
     - Commit response (table below)
   * - ``compl_valid_o``
     - out
     - 1
     - Completion report strobe, one cycle per report, no back-pressure
   * - ``compl_rpt_o``
     - out
     - ``bv_compl_rpt_t``
     - Completion report (table below)
   * - ``compl_pending_o``
     - out
     - 1
     - A committed instruction has not been reported complete yet
   * - ``abort_req_i``
     - in
     - 1
     - Level from the core: stop and quiesce for an interrupt
   * - ``quiesced_o``
     - out
     - 1
     - Level: the unit is quiet and precise
   * - ``st_drained_cnt_i``
     - in
     - 16
     - Scalar stores drained to memory, modulo 2^16
   * - ``vld_done_cnt_o``
     - out
     - 16
     - Completed vector load instructions, modulo 2^16
   * - ``vst_done_cnt_o``
     - out
     - 16
     - Completed vector store instructions, modulo 2^16
   * - ``xlat_req_valid_o`` / ``xlat_req_ready_i``
     - out / in
     - 1 / 1
     - Translation request handshake
   * - ``xlat_req_o``
     - out
     - ``bv_xlat_req_t``
     - Translation request
   * - ``xlat_rsp_valid_i`` / ``xlat_rsp_ready_o``
     - in / out
     - 1 / 1
     - Translation response handshake
   * - ``xlat_rsp_i``
     - in
     - ``bv_xlat_rsp_t``
     - Translation response
   * - ``axi_req_o``
     - out
     - ``bv_axi_req_t``
     - AXI4 manager request channels (AW, W, AR with valids, B and R readies)
   * - ``axi_rsp_i``
     - in
     - ``bv_axi_rsp_t``
     - AXI4 manager response channels (B, R with valids, AW, W and AR readies)
   * - ``bus_err_irq_o``
     - out
     - 1
     - Imprecise bus-error interrupt, a level held until the syndrome CSR is written

The struct types are parameters of ``bv_vpu`` with the ``bv_pkg`` types as defaults. The reduced
build uses ``bv_axi_r_req_t`` and ``bv_axi_r_rsp_t`` with 128-bit data.

Issue request
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``insn``
     - 32
     - Instruction bits: OP-V, LOAD-FP/STORE-FP with a vector width, or a SYSTEM CSR instruction on a vector CSR
   * - ``rs1``
     - 64
     - ``x[rs1]``, or ``f[rs1]`` as the core holds it for ``.vf`` forms and ``vfmv.s.f``, or the CSR write operand
   * - ``rs2``
     - 64
     - ``x[rs2]`` (stride, or AVL source of ``vsetvl``)
   * - ``frm``
     - 3
     - The core's dynamic rounding mode, ``fcsr.frm``
   * - ``st_cnt``
     - 16
     - Number of scalar stores earlier in program order than this instruction, committed or not, modulo 2^16

Vector FP instructions round with ``frm``. An FP instruction issued with ``frm`` 5, 6 or 7 is an
illegal instruction, because those values are reserved in ``fcsr``. At SEW 32 an ``f[rs1]`` operand
whose upper 32 bits are not all ones is not NaN-boxed, and the unit uses the canonical NaN in its
place.

FP results follow IEEE 754 as RISC-V specifies it. Subnormal operands and results are
kept (never flushed), tininess is detected after rounding, and every NaN result is the canonical
NaN (``0x7fc00000`` or ``0x7ff8000000000000``). ``vfmin``, ``vfmax``, ``vfredmin`` and ``vfredmax``
return minimumNumber and maximumNumber: a single NaN operand gives the other operand, two NaNs
give the canonical NaN, a signaling NaN raises NV, and -0.0 is below +0.0. Widening
instructions convert their binary32 operands to binary64 exactly, and a signaling NaN operand
raises NV there.

Commit response
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``status``
     - 2
     - 0 committed, 1 exception, 2 interrupted
   * - ``res_kind``
     - 2
     - 0 none, 1 ``x[rd]`` result, 2 ``f[rd]`` result, 3 new ``vl`` (written to ``x[rd]`` by ``vsetvl``)
   * - ``res``
     - 64
     - Scalar result (``vsetvl`` family, ``vmv.x.s``, ``vfmv.f.s``, ``vcpop.m``, ``vfirst.m``, CSR read value)
   * - ``cause``
     - 6
     - Exception cause: 2 illegal instruction, 5 load access fault, 7 store access fault, 13 load page fault, 15 store page fault
   * - ``tval``
     - 64
     - Instruction bits for cause 2, faulting virtual address otherwise
   * - ``vstart``
     - 10
     - Element at which an excepted or interrupted instruction must resume
   * - ``vs_dirty``
     - 1
     - The instruction may have changed vector state, so the core sets ``mstatus.VS`` to Dirty
   * - ``fflags``
     - 5
     - For exception and interrupted responses, FP flags accrued by the elements below ``vstart``
   * - ``vxsat``
     - 1
     - For exception and interrupted responses, saturation by the elements below ``vstart``

``vs_dirty`` is 1 for every vector instruction and ``vsetvl`` that commits, for a CSR
instruction that writes, for an exception response that moved ``vstart`` and for every
interrupted response. It is 0 for illegal instructions and CSR reads. A committed response
carries ``vstart`` 0, except for a CSR instruction, which carries ``vstart`` as it leaves it.

Completion report
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``fflags``
     - 5
     - FP exception flags accrued by the instruction, ORed into ``fcsr.fflags`` by the core
   * - ``vxsat``
     - 1
     - The instruction saturated, so ``vxsat`` has been set in the unit

Translation
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``xlat_req_o.vpn``
     - 52
     - Virtual page number (address bits 63 to 12)
   * - ``xlat_req_o.store``
     - 1
     - Translate for a store (write permission checked)
   * - ``xlat_req_o.id``
     - 2
     - Sequence number of the request, incremented modulo 4 per request
   * - ``xlat_rsp_i.ppn``
     - 44
     - Physical page number
   * - ``xlat_rsp_i.page_fault``
     - 1
     - The access raises a page fault
   * - ``xlat_rsp_i.access_fault``
     - 1
     - The access raises an access fault (PMP or PMA)
   * - ``xlat_rsp_i.id``
     - 2
     - Must equal the id of the oldest request without a response

Instruction flow at the ports
-----------------------------

The core sends instructions in program order. It may send any number of younger vector
instructions before the response of an older one arrives, as far as ``issue_ready_o`` allows. The
core retires a vector instruction and every younger instruction only after the vector
instruction's commit response. It keeps every instruction that has had no response, because
after an exception or interrupted response it must send them again.

Every instruction that reaches commit gets exactly one commit response, in program order.

* ``vsetvli``, ``vsetivli``, ``vsetvl`` and vector CSR instructions execute in decode and respond
  with status committed and their result. ``vsetvl`` with ``rd`` and ``rs1`` both ``x0`` keeps
  ``vl`` as ``min(vl, VLMAX)`` of the new ``vtype``. Reads and writes of ``vxsat``, ``vcsr`` and
  ``vbuserr`` wait until every older instruction has completed.
* Arithmetic, mask and permute instructions respond when they commit. That can be before they
  finish. Long instructions (integer divide, FP divide and square root, ``vrgather``,
  ``vrgatherei16``, ordered FP reductions) respond only when they finish.
* Unit-stride, whole-register, mask and fault-only-first memory instructions respond once every
  page they touch is translated without fault and their ordering waits are met. Strided, indexed
  and segment memory instructions respond when they finish.
* Instructions that return a scalar (``vmv.x.s``, ``vfmv.f.s``, ``vcpop.m``, ``vfirst.m``)
  respond when the value is known.
* An illegal instruction responds with status exception, cause 2 and ``tval`` set to the
  instruction bits, in order.
* A precise memory fault responds with status exception, the cause, the faulting address in
  ``tval`` and the faulting element in ``vstart``. Elements below ``vstart`` have been written.
  No register element and no memory byte at or past ``vstart`` has been written.
* A fault-only-first load whose first faulting element is past element 0 does not trap. It
  responds committed and sets ``vl`` to the number of elements loaded.
* For segment accesses ``vstart`` counts segments. A fault on any field of segment k reports
  ``vstart`` k and leaves every field of segment k unwritten, in the registers for a load and in
  memory for a store. A segment fault-only-first load trims ``vl`` to k when k is past 0.

An exception response and an interrupted response flush every younger instruction, so those get
no response. ``issue_ready_o`` stays low from the cycle after such a response is produced until
the core has taken it, so every instruction sent before it and not answered was flushed. The core sends them again after the trap, starting with the instruction that
trapped, with ``vstart`` restored first by a ``csrw vstart`` through the issue port.

Translation requests of the instructions that an exception flushes are not waited for either.
The unit counts the requests outstanding in the cycle the exception response is first offered on
``commit_valid_o``, a request still being offered on ``xlat_req_valid_o`` included, and accepts
and discards exactly that many responses as they arrive, in order. A response taken before that
cycle belongs to its request as usual. The discarded requests count toward the four outstanding,
so the unit never has more than four, its own and flushed ones together. A memory instruction sent
after the exception gets the responses to its own requests, which come after the discarded ones.
Interrupted responses follow the rule for aborts (Requests that meet at abort, below).

The completion report of a committed instruction arrives after its commit response, in program
order. The core ORs ``fflags`` into ``fcsr.fflags``. Before the core reads or writes
``fflags``, ``frm`` or ``fcsr`` it waits until ``compl_pending_o`` is low, so that no vector
instruction still has flags to report and no vector instruction reads a stale ``frm``.

The unit keeps ``vxsat``. Every read and every write of ``vxsat`` and ``vcsr``, in any CSR form,
waits inside the unit until every older vector instruction has completed, so a read after a
saturating instruction always sees its saturation and a ``csrwi vxsat, 0`` behind a saturating
instruction always leaves 0.

Reductions
~~~~~~~~~~

A reduction writes only element 0 of ``vd``, and every other element of ``vd`` keeps its value.
With ``vl`` 0 it writes nothing. A reduction issued with a nonzero ``vstart`` is an illegal
instruction. When no element is active, element 0 of ``vd`` takes ``vs1[0]`` bit for bit (a NaN
is not made canonical) and ``fflags`` stays 0.

``vfredusum`` and ``vfwredusum`` add in the fixed tree order of the architecture document
(section Permutes and reductions), with inactive elements replaced by -0.0 (+0.0 when ``frm`` is
RDN). Their result and ``fflags`` are exactly those of that order, which can differ from
``vfredosum`` on the same operands. ``vfredosum`` and ``vfwredosum`` add the active elements in
element order, starting from ``vs1[0]``. ``vfredmin`` and ``vfredmax`` give the same result in
any order. ``fflags`` is the OR of the flags of every add in the order used, plus NV for a
signaling NaN among the active elements of a widening reduction.

.. list-table:: Reductions at abort
   :header-rows: 1

   * - Case
     - Outcome
   * - The abort reaches a reduction before its last source element group was read
     - It responds interrupted with ``vstart`` 0 and restarts from element 0. Nothing of it was written.
   * - The abort reaches it after that read
     - It finishes, writes element 0 and responds committed.

Interrupts and abort
--------------------

The core raises ``abort_req_i`` to take an interrupt and holds it until it sees ``quiesced_o``.
From the cycle after ``abort_req_i`` rises, ``issue_ready_o`` is low and decode stops. The
instruction queue and the decode stage are flushed, with or without an interrupted response, and
nothing that was in them gets a response. The oldest instruction that has not committed stops at
its next element-group boundary (element boundary for strided, indexed and segment accesses),
lets its in-flight element groups write, and responds with status interrupted and ``vstart`` set
to its first unwritten element. An instruction that has not issued an element group when the
abort reaches it stops before its first one and reports its own ``vstart``. The vstart-zero instructions (reductions, ``vcompress``,
``viota``, ``vmsbf``, ``vmsif``, ``vmsof``, ``vcpop``, ``vfirst``) report ``vstart`` 0 and
restart from the beginning. Those other than reductions may have written part of their result,
which the restart writes again. Every younger instruction is flushed. Committed instructions
drain. An instruction that restarts from its beginning (the vstart-zero instructions, and a
strided or indexed store interrupted in its probe pass) completes only if the core lets it run to
its end between two interrupts.

``quiesced_o`` rises when no committed instruction can still write architectural state, the
translation requests are accounted for and every response owed has been sent. It rises within
96 cycles of ``abort_req_i`` with a 30-cycle memory latency (R data 30 cycles after its AR, B 30
cycles after its WLAST, AR, AW and W never stalled), for any mix of instructions in flight.
Outstanding translation requests are not waited for. Every AW and W beat of a committed store has
left when ``quiesced_o`` rises, but its B responses and the R data of flushed loads may still be
outstanding, because they change no architectural state. While both levels are high nothing is
accepted and nothing is sent. A translation request or AR that is being offered when
``quiesced_o`` rises stays offered until it is taken, and its response is discarded. An AR that
waits behind it in the unit is sent before ``quiesced_o`` rises, so with ARREADY held low
``quiesced_o`` can wait for an AR handshake. When the core drops ``abort_req_i``,
``quiesced_o`` falls in the next cycle and the unit accepts instructions again.

.. list-table:: Requests that meet at abort
   :header-rows: 1

   * - Case
     - Outcome
   * - ``abort_req_i`` rises while a commit response is waiting on ``commit_valid_o``
     - The response stands and its instruction is committed. From the first cycle in which ``abort_req_i`` is high, only an instruction whose work has already finished can still commit, and the abort applies to the instructions after it.
   * - The instruction chosen for the interrupted response finishes before it reaches a boundary
     - It commits with a committed response, and the younger instructions, already flushed, get none.
   * - ``abort_req_i`` rises in the cycle in which the oldest uncommitted instruction reports a fault
     - The fault wins. The response is an exception with the fault's cause, ``tval`` and ``vstart``. The core takes the exception and keeps the interrupt pending.
   * - ``abort_req_i`` rises while no instruction is uncommitted
     - No interrupted response is sent. Decode and the queue are flushed, committed work drains and ``quiesced_o`` rises.
   * - A translation response arrives after an abort
     - It is accepted and discarded. The unit counts the requests outstanding at the abort and discards exactly that many responses, which is exact because responses come in order. A response that arrives in the cycle ``abort_req_i`` rises is still used.
   * - A translation request is waiting to be sent at an abort
     - A request already offered on ``xlat_req_valid_o`` stays offered until the TLB takes it, and its response is discarded as well. ``quiesced_o`` waits for that handshake. A request not yet offered (because four are outstanding) is never sent. Requests of an instruction flushed by an exception are treated the same way.
   * - A unit-stride store is interrupted after the AW of a burst
     - The AW of a burst can leave before the burst's first beat is ready. The rest of the burst already announced on AW goes out with all strobes low, which is the whole burst when the abort comes before its first beat. ``vstart`` is the element holding the first byte not sent, so that element may be partly written and is written again on resume.
   * - A unit-stride load is interrupted
     - It sends no more reads, writes the EGs whose reads were already sent, and reports ``vstart`` at the first element of the first unwritten EG.
   * - A strided, indexed or segment load is interrupted
     - It sends no read for a later segment, waits for the reads already sent and writes their segments, and reports ``vstart`` at the first segment not written. A segment whose reads were only partly sent (because a translation it needed was dropped by the abort) is not written and becomes ``vstart``.
   * - A strided, indexed or segment store is interrupted
     - It sends no W beat for a later segment and reports ``vstart`` at the first segment whose beats were not all sent. A store stopped inside a segment, which happens only when a translation it needed was dropped, may have written some fields of segment ``vstart``, and they are written again on resume.
   * - A strided or indexed store is interrupted during its probe pass
     - Nothing has been written, and it reports its own ``vstart``.

Element-path accesses
---------------------

Strided, indexed and segment accesses move one element field per cycle, each as a single-beat
read or write with byte strobes. A field that crosses a beat boundary (and so every field that
crosses a 4 KiB page) is split into two beats, and each beat is translated through the page it
touches. A translation request is sent whenever a beat lies on a different page than the beat
before it, with at most four requests outstanding, so an indexed access can translate one page
per element. Masked-off elements are neither translated nor accessed, and a masked-off element
can never fault.

An indexed access reads its index EGs in element order, the next one while the current one is
in use, so only its first index EG delays its reads.

A load reads ahead of its register writes with up to 16 reads outstanding. Its elements are
written to the registers in element order, and each element, or each whole segment, is written
only after all of its beats have returned without error.

While a strided, indexed or segment load sends its reads, the next vector memory instruction, if
it is also an element-path load, may read its indices and translate its pages. When its
ordering waits are met and its first translation has returned by then, its first read follows the
older load's last read with at most two AR cycles idle while a read ID is free, and it sends its
reads while the older one's are still outstanding. The 16 reads
outstanding count both loads. At most two element-path loads are in flight this way. The younger
one's R beats are taken, and its registers written, only after the older one has finished.

While a strided, indexed or segment store runs, the next vector memory instruction, if it is
also an element-path store, may run its probe pass, walk its elements and read its first source
EG. It writes only once it has become the oldest uncommitted instruction. An older store that
ends normally reports its end, and so commits, once its last beat's data has been read, which can be a cycle
before that beat is sent. From then on an abort no longer stops it, and it sends its remaining
beat before ``quiesced_o`` rises. Stores still leave in program order. When the younger store's
probe pass is over by then, its ordering waits are met, fewer than 8 writes are outstanding and
the core takes commit responses at once, its first W beat follows the older store's last W beat
with at most two AW cycles idle. Element-path stores and loads do not overlap, because the ordering
rules below make a store wait for the last R beat of every older strided or indexed load, and a
load for the B responses of every older strided or indexed store.

A store first runs a probe pass that translates every beat it will write, in element order,
without sending anything on AXI. Its access pass then writes the segments below the first fault
found by the probe. When the probe pass took the translations of at most eight new pages, the
access pass uses them and sends no translation request. Otherwise it translates again as it goes.
A store that faults in its probe pass therefore writes every active segment below the fault and
then reports the fault.

Younger vector memory instructions do not translate until an element-path access has sent its
last read and had all of its translations answered (for a load) or finished (for a store), except
the one element-path access of the same kind right behind it, as described above. Translation
requests of the two can alternate on the translation port, and each response belongs to the
request it answers in order.
Element-path accesses commit only when they finish, so younger instructions never commit before
them. When the older of two element-path loads in flight traps or is interrupted, the younger one
is flushed with the other younger tags and its outstanding reads are dropped.

Memory ordering
---------------

Vector memory instructions execute in program order with respect to each other as seen by
memory, under the rules below. The core and the unit exchange counts, because levels cannot tell
an older access from a younger one.

* A vector memory instruction sends nothing on AXI until ``st_drained_cnt_i`` has reached its
  ``st_cnt`` (modular comparison over 2^15).
* A vector load waits for the B responses of every older vector store whose byte range overlaps
  it, and of every older strided or indexed store.
* A vector store waits for the last R beat of every older vector load whose byte range overlaps
  it, and of every older strided or indexed load.
* Overlap is decided on virtual byte ranges from the element at ``vstart`` to the last body
  element, ignoring masks. Two virtual pages that map to one physical page are not detected as
  overlapping, so software must not alias them between vector loads and stores in flight.
* All writes use one AWID, so vector stores leave and complete in program order.
* ``vld_done_cnt_o`` counts vector load instructions whose data has all returned and been
  written. ``vst_done_cnt_o`` counts vector store instructions whose B responses have all
  returned. A trapped instruction is counted once, when its resumed copy completes. A flushed
  instruction is never counted.
* The core tags each scalar load with the number of vector stores it sent before it, and each
  scalar store with the numbers of vector loads and vector stores sent before it. It holds a
  scalar load until ``vst_done_cnt_o`` reaches its tag, and a scalar store until both counts
  reach its tags.
* On every exception or interrupted response the core rolls its sent counts back to the vector
  loads and stores that have received a committed response, and it removes from its scalar store
  count the scalar stores it flushed.
* The core sends a vector instruction only after every older scalar load has its data. The counts
  above cover older scalar stores only, so without this rule a vector store could overwrite a
  location before an older scalar load had read it.

.. list-table:: Requests that meet on one address
   :header-rows: 1

   * - Case
     - Outcome
   * - A scalar store, then a vector load of the same bytes
     - The load sees the store (``st_cnt`` covers it, committed or not).
   * - A vector store, then a scalar load of the same bytes
     - The scalar load sees the vector store (it waits for ``vst_done_cnt_o``).
   * - A vector load, then a scalar store to the same bytes
     - The vector load sees the old data (the scalar store waits for ``vld_done_cnt_o``).
   * - A vector load after an older overlapping vector store
     - The load sees the stored data (it waits for the store's B responses).
   * - Two vector stores to the same bytes
     - The younger store's data remains (one AWID, program order).
   * - An indexed store with repeated indices
     - Elements are written in element order, so the highest-numbered active element's data remains, for ordered and unordered forms alike.
   * - A vector load and an older non-overlapping vector store
     - The order on AXI is free.
   * - A vector store and an older vector load of the same bytes
     - The store waits until the load has written its register, so the load sees the old data.

AXI4 usage
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Burst type
     - INCR for unit-stride, whole-register and mask accesses, single beats (``len`` 0) for strided, indexed and segment elements
   * - Size
     - Always the full data width (``size`` = 5 in the default build, 4 in the reduced build); partial beats use strobes
   * - Address
     - Aligned to the data width; a burst never crosses a 4 KiB boundary
   * - Read IDs
     - 0 to 15 from a free pool, at most 16 reads outstanding; R beats of different IDs may interleave
   * - Write ID
     - Always 0, at most 8 writes outstanding, W beats in AW order, ``wlast`` on the last beat
   * - ``rready``, ``bready``
     - High in every cycle from the first cycle in which the ports are open after reset (Reset, below), so R and B are never stalled. A read is taken from the LSU only once its read ID and ``len`` + 1 slots of the load reorder buffer are free, so every R beat has its slot before the AR leaves, and a B response only moves the count of outstanding writes (and latches the syndrome on an error)
   * - Read order
     - ARs leave in the order of the unit's read requests, and an ID is used again only after the last beat of its burst has arrived. R beats are taken in any ID order, and each goes to its burst's next slot. The beats leave the reorder buffer in AR order, each once, and the beats of a killed load are dropped there
   * - ``cache``, ``prot``
     - ``4'b0011`` (normal, non-cacheable, bufferable), ``3'b000``
   * - OKAY, EXOKAY
     - Success
   * - SLVERR, DECERR on an R beat of a load that has not committed
     - Precise. The load writes its elements below the element (or segment) of the failing beat and nothing at or past it, and gets a load access fault (cause 5) at that element, with ``tval`` the virtual address of the first byte of that beat's part of the element. Nothing is latched in the syndrome CSR. A fault-only-first load whose failing element is past 0 trims ``vl`` instead.
   * - SLVERR, DECERR on an R beat of a load that has committed
     - Imprecise. The syndrome CSR latches the first error, ``bus_err_irq_o`` rises, and the load's data is written as returned.
   * - Which of the two rows above applies
     - The unit decides from whether the load has committed when the error reaches its commit stage, four cycles after the R beat, whether or not the load has write permission by then. A load whose committed response left before the failing beat takes the imprecise row, and a load that is still uncommitted four cycles after the failing beat takes the precise row. Otherwise either row can apply, and the load gets exactly one commit response in both cases. Strided, indexed and segment loads commit only when they finish, so they always take the precise row, while unit-stride, whole-register and mask loads commit once translated and can take either. For a unit-stride, whole-register or mask load the element is the first active element with a byte in the failing beat. A failing beat with no active element is written as returned. When several beats of one load fail, a beat is classified only if no lower beat of that load was classified before, because bursts can return out of order, and the lowest precise one gives the fault.
   * - SLVERR, DECERR on a B response of any store
     - Imprecise, as above, whether or not the store has committed. A unit-stride store commits before its first W beat, and a strided, indexed or segment store once the data of its last beat has been read, so B responses of its earlier beats can arrive before it commits.
   * - A B error and an imprecise load error reaching the syndrome in the same cycle
     - The B error is latched first

Vector CSRs
-----------

CSR instructions on the registers below arrive through the issue port. The register header
``include/bv_csr.h`` gives the same numbers and fields.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Contents
   * - 0x008
     - ``vstart``
     - read-write
     - Element index at which the next vector instruction starts. Writes keep the low 9 bits (default build) or 7 bits (reduced build)
   * - 0x009
     - ``vxsat``
     - read-write
     - Bit 0: fixed-point saturation accrued
   * - 0x00A
     - ``vxrm``
     - read-write
     - Bits 1:0: fixed-point rounding mode (0 rnu, 1 rne, 2 rdn, 3 rod)
   * - 0x00F
     - ``vcsr``
     - read-write
     - Bit 0 ``vxsat``, bits 2:1 ``vxrm``
   * - 0xC20
     - ``vl``
     - read-only
     - Vector length
   * - 0xC21
     - ``vtype``
     - read-only
     - Bit 63 ``vill``, bit 7 ``vma``, bit 6 ``vta``, bits 5:3 ``vsew``, bits 2:0 ``vlmul``
   * - 0xC22
     - ``vlenb``
     - read-only
     - VLEN/8 (64 in the default build)
   * - 0x5C0
     - ``vbuserr``
     - read, write clears
     - Bus-error syndrome (fields below)

.. list-table:: ``vbuserr`` fields
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 63
     - ``valid``
     - An error has been latched; ``bus_err_irq_o`` follows this bit
   * - 62
     - ``write``
     - The error was on a write (B) rather than a read (R)
   * - 61:60
     - ``resp``
     - The AXI response, 2 SLVERR or 3 DECERR
   * - 55:0
     - ``addr``
     - Physical address of the failing beat

Only the first error is latched. Any CSR instruction that writes ``vbuserr`` clears it, whatever
the value. An error that arrives in the cycle of the clearing write is latched after the clear.

Reset
-----

The unit has one clock and one reset. While ``rst_ni`` is low every valid and ready output is low
and no transfer is accepted. ``rst_ni`` is released through a two-stage synchronizer, so the unit
leaves reset on the second rising edge of ``clk_i`` after ``rst_ni`` rises. Its valid and ready
outputs rise no earlier than the cycle after that, because the units behind the ports gate their
handshakes on a register that is set on its first clock edge out of reset. ``issue_ready_o`` is
therefore first high after the third rising edge, and an instruction presented then is accepted.

A reset drops every instruction and every outstanding translation and AXI transaction. A reset
in mid-traffic must therefore include the TLB and the AXI subordinate, or the interconnect port
that holds the unit's transactions. Resetting the unit alone, while the core, TLB and memory keep
running, is defined only when ``quiesced_o`` is high or the unit has received no instruction since
its last reset, and no AXI or translation transaction is outstanding or being offered. After
such a reset the unit holds ``vl`` 0, ``vtype`` with ``vill`` set, ``vstart`` 0, ``vxrm`` 0 and
``vxsat`` 0, and the register file contents are undefined. ``vld_done_cnt_o`` and
``vst_done_cnt_o`` restart at 0, so a core that resets the unit alone clears its sent counts of
vector loads and stores with it.
