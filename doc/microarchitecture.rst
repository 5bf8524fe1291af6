Scarp-VPU microarchitecture
===========================

Scarp-VPU runs on one clock with one synchronous active-low reset. Instructions arrive over the issue
port, are decoded in order by ``scp_issue``, renamed by ``scp_shadow``, placed in the instruction window
of ``scp_seq`` and dispatched to a functional unit. Units work by element group (EG, 256 bits, a quarter
of a register), read and write the register file ``scp_vrf`` through per-unit ports, and report back to
the window. Responses leave in program order through the response queue of ``scp_issue``, which
takes them from the window or, for instructions finished at decode, from its own local queue.

.. code-block:: text

   issue --> +-----------+   uop     +-------------+  renamed uop  +-------------+
   resp  <-- | scp_issue | --------> | scp_shadow  | ------------> |  scp_seq    |
             | queue,    | <-------- | maps, pool, | <-----------> | window,     |
             | decode,   |  commit,  | commit,     |  candidate,   | scoreboard, |
             | CSRs      |  rollback | rollback    |  release      | dispatch    |
             +-----------+           +-------------+               +-------------+
                |     ^                                          dispatch, |    ^ reports
        regions |     | bus errors                               kill,     |    |
                v     |                                          cmt_tag   v    |
             +------------------------------------------------------------------+
   AXI4 <--> |  scp_lsu   scp_alu   scp_mac   scp_rq   scp_perm   scp_mask       |
             +------------------------------------------------------------------+
                          read and write requests |  ^ read data, write bus
                                                  v  |
                          scp_vrf: 4 banks x (2 read, 1 write) ports

Shared types, opcodes and sizes are in ``rtl/scp_pkg.sv``. Functions that several units use (a scalar
replicated at SEW, element flags spread over the bytes of their elements, the number of elements per EG
as a shift, and the rounding increment under vxrm) are in ``rtl/scp_unit_pkg.sv``. Most units keep their
own types, sizes and port numbers in a package of their own (``scp_issue_pkg``, ``scp_alu_pkg``,
``scp_mac_pkg``, ``scp_rq_pkg``, ``scp_perm_pkg`` and ``scp_lsu_pkg``). The rest of this document
defines the interfaces between the units. The ports and registers seen by software and by the system are
specified in the interface specification.

Module hierarchy
----------------

Every module is in a file of its own under ``rtl/``, and the RAM wrapper ``scp_ram_1r1w`` with the
simulation models of its macros is under ``rtl/ram/``. The instance counts are given in parentheses.

.. code-block:: text

   scp_vpu
     scp_issue
       scp_issue_cls (2, one a simulation-only check of the other)
         scp_issue_opv, scp_issue_mem
       scp_issue_dec, scp_issue_vset, scp_issue_csr
       scp_issue_ptr (3: issue queue, local queue, response queue)
     scp_shadow
     scp_seq
       scp_seq_entry (2), scp_seq_window, scp_seq_board
       scp_seq_disp_alu, scp_seq_disp_mac, scp_seq_disp_rq,
       scp_seq_disp_perm, scp_seq_disp_mask, scp_seq_disp_lsu
         scp_seq_disp (1 in each)
     scp_vrf
       scp_vrf_bank (4)
         scp_ram_1r1w (2), each of four fakeregfile_64x64
       scp_vrf_return (6)
     scp_alu
       scp_alu_slot (4), scp_alu_wbuf
       scp_alu_div
         scp_alu_adder (8)
       scp_alu_pipe
         scp_alu_exec
           scp_alu_lane (4)
             scp_alu_adder
         scp_mask_elem
     scp_mac
       scp_mac_queue
         scp_unit_operands
           scp_unit_store (4)
       scp_mac_mul, scp_mac_sum, scp_mac_wbuf, scp_mask_elem
     scp_rq
       scp_rq_queue
         scp_unit_operands
           scp_unit_store (4)
       scp_rq_mul (8), scp_rq_sum (8), scp_rq_clip (8), scp_mask_elem, scp_perm_wbuf
     scp_perm
       scp_perm_plan, scp_perm_fetch, scp_perm_reduce, scp_mask_elem
       scp_perm_exec
         scp_perm_slide, scp_perm_gather, scp_perm_compress
       scp_perm_report
         scp_perm_wbuf, scp_unit_check (simulation only)
     scp_mask
       scp_perm_fetch, scp_mask_elem
       scp_perm_report
         scp_perm_wbuf, scp_unit_check (simulation only)
     scp_lsu
       scp_lsu_table
         scp_lsu_table_bank (4)
       scp_lsu_check
         scp_lsu_check_range
           scp_lsu_region (2)
         scp_lsu_region (2)
       scp_lsu_rob
         scp_ram_1r1w, of eight fakeregfile_128x64
       scp_lsu_fetch_entry (4)
         scp_lsu_fetch
       scp_lsu_drain, scp_lsu_st
         scp_mask_elem (1 in each)
       scp_lsu_elem
         scp_lsu_elem_addr
           scp_lsu_region
         scp_lsu_elem_bus
         scp_lsu_fetch_elem (3)
           scp_lsu_fetch
         scp_mask_elem
       scp_lsu_wbuf, scp_lsu_report
       scp_lsu_port
         scp_lsu_slice (5)

Tags and age
------------

Every instruction that leaves decode, including CSR accesses, ``vset{i}vl{i}`` and illegal
instructions, takes the next window tag (``tag_t``, 6 bits). Tags are given in program order, starting at
0 after reset. After a trap of the instruction tagged T, the next instruction takes tag T + 1. At most 16
instructions are in the window, so ``tag_older(a, b)`` compares any two live tags by the sign of their
difference. The register-file arbiters resolve a conflict in favour of the older tag, and between
requests of one tag in favour of the lower port index. Inside the ALU, chained work goes ahead of older
work (see `Integer ALU`_).

Decode to window
----------------

``scp_issue`` hands a decoded ``uop_t`` to ``scp_shadow`` with a valid/ready handshake (``dec``). The
uop carries everything the units need, already resolved at decode:

* ``unit`` and the unit's opcode ``op``. ``UNIT_NONE`` marks an instruction finished at decode
  (``vset{i}vl{i}``, CSR access, an illegal instruction, or an instruction that updates no element).
  Its response is in ``ltrap``, ``lcause`` and ``ldata``. When ``ltrap`` is clear, ``scp_issue`` sends
  that response itself (see `Window status towards decode`_) and the window entry later commits
  without one.
* ``vtype``, the architectural ``vl``, the effective element count ``evl`` the unit processes (whole
  register moves and accesses, ``vlm.v`` and ``vsm.v`` differ from ``vl``), ``vstart``, ``vxrm`` and the
  two trap enables, all as they stood for this instruction in program order, and ``vm``.
* ``scalar`` holds x[rs1], the sign- or zero-extended immediate, or x[rs3] for ``scp.vrq``, when
  ``src1_scalar`` is set. ``opb`` holds x[rs2].
* Register groups: ``vd``, ``vs1``, ``vs2`` with ``nreg_*`` (registers in the group, 1 to 8, fractional
  LMUL counting as 1), ``eew_*`` and ``*_mask`` (mask-register layout). ``rd_vs1``, ``rd_vs2`` say which
  sources are read, ``rd_vs3`` that the vd group is read as a source (store data, accumulator), and
  ``wr_vd`` that the vd group is written and so renamed. ``rd_vd`` asks for the old destination values
  as well (merges under tu/mu/prestart, accumulators).
* ``lsu_mode`` (unit-stride, strided, unordered or ordered indexed, mask, whole-register or
  fault-only-first) and ``nf`` (segment fields less one, or whole registers less one) of a load or store.
* ``trappable`` (the instruction may still fault, so its response waits for the unit's status),
  ``result`` (its response carries a scalar from the unit), ``hold_vl`` (fault-only-first: decode waits
  for its response before the next instruction).

Decode reads a copy of the issue-queue head kept in a register beside the queue, together with the
encoding class of the head instruction (``insn_class_t`` from ``scp_issue_cls``). Both are loaded when
an entry becomes the head, from the next entry or straight from the issue port, and the class is taken
under the SEW that will be in force at decode, which is the one set by a ``vset{i}vl{i}`` leaving decode
in that cycle. The legality checks therefore start from flops. A CSR write, the vtype and vl of a
``vset{i}vl{i}`` and every vstart update except the clear by a vector instruction are decided without
the vector legality checks, whose verdict is applied last. The copy adds no stage, so an instruction
accepted into an empty queue is decoded in the next cycle.

``scp_issue_cls`` classes the OP-V and custom-2 words in ``scp_issue_opv`` and the loads and stores in
``scp_issue_mem``. ``scp_issue_dec`` applies vtype, vl and vstart to the class, forms the uop and gives
the legality verdict, ``scp_issue_vset`` computes the vtype and vl of ``vset{i}vl{i}``, and
``scp_issue_csr`` holds the CSRs. The issue, local and response queues each keep their pointers in an
``scp_issue_ptr``.

``scp_shadow`` renames the uop into ``ruop_t``: ``pvd`` are fresh physical registers for the written
group, ``pvd_old`` the current mapping of the vd group (the superseded registers of a writer, the data
of a store, the accumulator of a multiply-add), ``pvs1`` and ``pvs2`` the source groups, ``pvs3`` the
group after vs1 (the shift group of ``scp.vrq``) and ``pv0`` the current v0. Entries past ``nreg_*`` are
don't-care. Allocation is all-or-nothing and stalls while the pool is short.

Rename has no holding stage. ``scp_shadow`` raises ``ren_valid`` only in a cycle in which it accepts a
``dec`` uop, which it does only while the window has room (``ren_ready``), enough preselected free
registers are at hand, no trap waits at the commit point and no kill was raised in the previous cycle.
So ``ren_valid`` is never high in a trap-response cycle or in the cycle after it, and the uop enters the
window at the end of its cycle with the tag ``ren_tag``. The rest of the
link between the two units is:

.. list-table::
   :header-rows: 1

   * - Signals
     - Direction
     - Meaning
   * - ``cand_valid``, ``cand_uop``, ``cand_st_*``
     - seq to shadow
     - The oldest entry that has not responded (tag ``cmt_tag``) and the status its unit reported
   * - ``cmt_fire``, ``cmt_kill``
     - shadow to seq
     - That entry commits in this cycle, with a trap response when ``cmt_kill`` is set
   * - ``cand_rdone``
     - seq to shadow
     - The reads-done pointer has passed the candidate, or passes it in this cycle
   * - ``release`` (48 bits)
     - seq to shadow
     - Superseded registers of the committed entry that the reads-done pointer passes in this cycle
   * - ``reg_written`` (48 bits)
     - seq to shadow
     - All four ready bits of the register are set
   * - ``ret_valid``, ``ret_vxsat``
     - seq to shadow
     - The oldest entry retires in this cycle, with its saturation flag
   * - ``seq_unresp``, ``seq_busy``
     - seq to shadow
     - Some entry has not responded, or has not retired

While the commit point holds a known trap, ``scp_seq`` withdraws ``disp_valid`` without a handshake,
since every younger instruction is about to be killed, and ``scp_shadow`` renames nothing.

Up to eight free registers are preselected into a register together with their count, so allocation
only compares ``nreg_vd`` with the count, and a group of n registers takes the first n of them. In a
cycle without an allocation the preselection is the eight lowest free registers. In the cycle of an
allocation it is the next eight of the set the current ones came from, so that the group size does not
feed the ranking logic. A register released or restored in one cycle can therefore be allocated from the
second cycle after it, or later while renames follow each other without a gap.

A status report is recorded in the window at the end of its cycle and the response is offered from the
next cycle. A non-trappable instruction without a result is offered from the cycle after its rename, so
an instruction never commits in its own rename cycle. When a commit and a rename name one architectural
register in the same cycle, the committed map takes the committing instruction's register and the
speculative map the renamed one's. In a kill cycle the speculative map is reloaded from the committed
map including that cycle's commit of T. One entry
retires per cycle, and the reads-done pointer passes at most one entry per cycle.

Window, scoreboard and dispatch
-------------------------------

``scp_seq`` holds 16 entries in program order. Each functional unit has its own dispatch port
(``disp_valid``, ``disp_ready``, ``disp_uop``). Instructions of one unit are dispatched in program order;
units do not wait for each other. A killed instruction is never dispatched, including in the kill cycle.

The scoreboard is one ready bit per physical EG (48 x 4), exported as ``eg_ready``. The bits of a
register are cleared when the register is allocated and each is set at the end of the cycle in which
that EG's write is granted. Registers 0 to 31 are ready after reset. A register-file read is granted
only for an EG whose ready bit is set.

``scp_seq`` is split into sub-modules so that each can be laid out alone. The reads-done pointer, the
release of superseded registers and the kill register stay in ``scp_seq`` itself, which also keeps the
window's registers under their own names as wires, since the proofs and testbenches read them by
hierarchical name.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``scp_seq_entry``
     - Payload of eight entries, written at rename (two instances, one per half of the window)
   * - ``scp_seq_window``
     - Per-entry status, the head, commit and tail pointers, the commit candidate and retirement
   * - ``scp_seq_disp_alu``, ``scp_seq_disp_mac``, ``scp_seq_disp_rq``, ``scp_seq_disp_perm``,
       ``scp_seq_disp_mask``, ``scp_seq_disp_lsu``
     - Dispatch of one unit, oldest entry first from the window head. Each holds one ``scp_seq_disp``
       and only sets its ``UNIT`` parameter, because a layout macro is named after its module and one
       module can therefore be taken with one parameter set only.
   * - ``scp_seq_board``
     - The scoreboard and ``reg_written``

Register file
-------------

Physical register p, EG k is held in bank (p + k) mod 4 at address p. Each bank has two read ports and
one write port. The register file has ``NRP`` (4) read request ports and one write request port per
unit, numbered by ``unit_e``.

Read
  A unit drives ``vrf_rreq_t`` {valid, preg, eg, tag} from a register. The request is granted
  (``rgnt``) in the same cycle when its EG is ready and it is among the two oldest requests for its
  bank. The data arrives on ``rdata`` with ``rvalid`` in the next cycle. A request that is not granted
  may change or be withdrawn.
Write
  A unit drives ``vrf_wr_t`` {valid, preg, eg, tag, data} from the head of its write buffer. The oldest
  request for a bank is granted (``wgnt``) and placed on the write bus. A request whose tag is killed by
  ``seq_kill`` in that cycle is never granted. A write of a killed instruction can still be granted in
  the trap-response cycle, before ``seq_kill`` is valid. Every write is a whole EG, so units merge
  masked-off, tail and prestart elements themselves. The bank is written from a register at the end of
  the cycle after the grant, so that the write bus does not drive the macro pins. A read granted in
  that cycle for the same bank and address takes the data from a bypass register.
Write bus
  For each bank, ``wbus`` shows the write granted in the current cycle. Operand queues that wait for an
  EG capture it from the write bus in that cycle, matched on preg and EG. Every capture point (the ALU
  slots, the MAC and RQ operand queues) only registers what it captures, and no unit decides anything
  else on the write bus in the grant cycle. The path from a write request through the arbitration and
  the bus therefore ends at the capture registers, and the captured operand is used from the next
  cycle. The bus is not registered inside the register file, because that would add a cycle to every
  chain, and a narrowing ALU consumer, which waits for its producer's second EG, would then miss the
  3-cycle chaining target.

Requests and write buffers are driven from registers, so that ``rgnt`` and ``wgnt`` are the only
combinational paths from the register file back into a unit.

A unit need not reset the payload of a request (preg, EG, tag and data), so at gate level it is X
while the request is idle. The bank of a request is therefore decoded from its preg and EG and
qualified with its valid (a read with its eligibility) before it reaches any select. This keeps the X
of an idle payload out of the grants, the valid bits of ``wbus`` and the macro read enables of a
netlist, where a restructured select could otherwise pass it on. The fields of a ``wbus`` slice with
no request are zero.

``scp_vrf`` is split into the modules below so that each can be laid out alone. The age orders are
computed once in ``scp_vrf`` and shared by the four banks.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Module
     - Instances
     - Contents
   * - ``scp_vrf``
     - 1
     - Read eligibility, the pairwise age order of the read requests, the grant and port of each read,
       and the bank and port of each granted read, registered for the return. For the write requests,
       the valid-qualified bank decode, the pairwise age order and the kill.
   * - ``scp_vrf_bank``
     - 4
     - The write winner and grants of one bank, its ``wbus`` slice, the write and bypass registers,
       the address select of its two read ports and its two RAM copies (eight ``fakeregfile_64x64``
       macros).
   * - ``scp_vrf_return``
     - 6
     - The read crossbar of one unit's four read ports, which selects one of the eight bank read ports
       by the bank and port registered at the grant.

Unit reports and kill
---------------------

Each unit drives one ``unit_rpt_t`` per cycle with three independent events:

``rdone``
  The instruction can make no further register-file read of any kind: sources, v0, indices, and
  old-destination EGs for tail, prestart, inactive and cut elements. Every dispatched instruction
  reports it once, even one that reads nothing. A load may report it at dispatch only if it is
  unmasked, not indexed, not fault-only-first, has vstart 0 and no tail under tu. A trapping instruction
  reports it only after the reads for its cut EGs. The window frees registers on this report, so a
  report that comes early lets a register be reused under a pending read.
``done``
  Every EG of the instruction's destination group has been written (once each), with ``done_vxsat``
  set if any element saturated. Every dispatched instruction reports it once.
``st``
  Status of an instruction marked ``trappable`` or ``result``: either clear (with the scalar result in
  ``st_data`` if any, and for a fault-only-first load that trimmed vl, ``st_vl_valid`` and the new
  ``st_vl``), or a trap with ``st_cause``, ``st_elem`` (the first offending element) and ``st_data``
  (tval). A unit that reports a trap goes on to write the remaining EGs of the instruction with the old
  values (elements at or past ``st_elem`` keep their old values) and then reports ``done``.

``kill`` {valid, tag} kills every instruction younger than tag. In the cycle it is valid, every unit
drops every younger instruction from every stage, queue and buffer. The instruction with the kill tag
itself carries on. ``kill`` comes from a register, so it is valid in the cycle after the trap response
(K + 1, where the window sends T's trap response to ``scp_issue`` in cycle K). The timing around it is:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Window and maps
     - Units and register file
   * - K
     - T commits with its trap response. Younger entries leave the window, the tail and the reads-done
       pointer move back to T + 1, the speculative map is reloaded and the killed registers return to
       the pool. Reports of younger tags are ignored. Nothing is renamed or dispatched.
     - Units do not know of the kill yet. They may report, read, and have writes of killed
       instructions granted, which land in registers that have just returned to the pool.
   * - K + 1
     - Reports of tags younger than T are ignored. Nothing is renamed.
     - ``kill`` is valid. Units drop the killed instructions and the register file grants none of
       their writes.
   * - K + 2
     - Renaming resumes. The earliest allocation of a returned register is here, so it clears the
       register's ready bits after the last killed write has landed.
     - No killed instruction is left.

The trap response reaches ``o_resp_valid`` from the response queue in K + 1 at the earliest. Issue is
held from K + 1 until the cycle after the response is taken, and an instruction accepted in K is
flushed with the issue queue, so the handler bound (first handler instruction accepted within 8 cycles
of the trap response) is unchanged. Two assertions cover the
sequence: no rename in K or K + 1, and every write on the write bus belongs to a window entry that
holds its register.

Commit, release and rollback
----------------------------

The oldest entry that has not responded commits when its response is known: at once for a
non-trappable instruction without a result (including a dot product made non-trappable by its
accumulator bound, see `Accumulator bounds`_), at its ``st`` report otherwise. Commit sends a
``cmt_t`` {valid, trap, cause, data, vl_valid, vl} to the four-entry response queue in ``scp_issue``
and moves the entry's new registers into the committed map. The commit waits while ``cmt_ready`` is
low, which it is while the response queue is full or a local response is due first (see `Window status
towards decode`_). ``scp_issue`` takes a trimmed vl of a fault-only-first load from the same
``cmt_t``. An entry that goes to no unit and cannot trap commits without a ``cmt_t``, since
``scp_issue`` has answered it.

A superseded register returns to the pool when three conditions hold:

#. its superseder W has committed,
#. the reads-done pointer has passed W, so every instruction up to and including W has reported
   ``rdone``, and
#. the register's own writer has set all four of its ready bits.

Only instructions up to W can read a register that W supersedes, so the in-order pointer is all the
read tracking needed. The writer condition covers a writer that committed early (a load after its
address check, a divide) and is still writing when W commits. The pointer moves one entry per cycle over
entries that reported ``rdone`` in an earlier cycle. Entries that go to no unit are read-done when they
enter the window. A quiet load also counts as read-done from the cycle after its clear ``st`` report,
which is the cycle it can commit, because it reads no register after its address check. A quiet load
is a unit-stride load with no segment fields and an agnostic tail, a mask load or a whole-register
load, unmasked and with vstart 0. The LSU reports its ``rdone`` one or two cycles later, and the entry
retires only after that report, so no report can name a retired tag.

W's registers are released in the cycle the pointer passes W if W has committed, or in the cycle W
commits if the pointer has already passed it or passes it then (``cand_rdone``). A released register
whose writer has not finished waits in a 48-bit pending bitmap in ``scp_shadow``. It enters the pool at
the end of the first cycle that starts with its four ready bits set, and can be allocated from the
second cycle after that.

An entry retires in program order once it has committed, reported ``rdone`` and ``done`` and been
passed by the pointer, which means its registers have already been released. Retirement merges its
vxsat into the CSR (``vxsat_set``) and frees the window entry. It no longer holds back release, so a
load at the window head does not keep younger superseded registers out of the pool.

A trap at the commit point T commits T (as partly written), sends the trap response and, in the same
cycle, raises ``rollback`` towards ``scp_issue``: the speculative map is reloaded from the committed map,
the registers allocated by killed entries return to the pool as one bitmap OR, the window tail moves
back to T + 1, and ``scp_issue`` flushes its queue and decode stage and restores T's vtype and vl with
vstart at the offending element (unchanged for an illegal instruction). Tags after T are given out
again, so a reads-done pointer that has passed T + 1 moves back to T + 1. Left ahead, it would count the
resumed instruction as read-done and free its old destination while its prestart merge still reads it.
T's destination EGs are all written (cut elements keep the old value), so its registers always fill
their ready bits and nothing is left in the pending bitmap. ``kill`` follows in the next cycle (see
`Unit reports and kill`_).

Because ``rdone`` comes only after an instruction's last read, the pointer waits for a long reader. A divide at LMUL 8 reads its sources for about 1,000 cycles and keeps every register superseded
by a younger instruction out of the pool until it finishes. This delays release and never deadlocks,
because the reader only waits for older instructions. Divides and gathers are not on the inference
path, so chaining is measured with a load, not a divide, at the window head.

Accumulator bounds
~~~~~~~~~~~~~~~~~~

With ``dotovf_en`` set a dot product is trappable, so its response waits for its last EG and every
younger group waits with it to become architectural. The scalar core also waits for that response
before its next scalar instruction, which empties the vector pipeline at every scalar instruction of a
loop. Most of these dot products cannot overflow. By the bit-growth rule of *Implementasi FFT Integer
FPGA*, section "Kedalaman sampel input sedikit", the four products of one element add at most
4 x 255 x 255 = 260,100 to it, less than 2^18, so an accumulator that starts small needs thousands of
dot products to reach 2^31.

``scp_shadow`` therefore keeps a 5-bit bound for every physical register, written when the register is
allocated. Bound b means that every element of the register, read at SEW 32, lies within b x 2^18 of
zero. Bound 31 means that nothing is known, and every register starts there at reset.

The rename decision does not read the bounds. Each architectural register has a speculative flag, set
while the register mapped to it has a bound of 29 or less, and a committed flag for the committed map.
A rename sets the flags of its destination group from the new bounds, a commit copies the bounds of
the committing registers into the committed flags, and a rollback reloads the speculative flags from the
committed ones. A bound changes only when its register is allocated from the pool, where it is in
neither map, so release leaves the flags unchanged. The assertions ``a_spec_safe`` and ``a_cmt_safe``
check in every simulation that each flag matches the bound of its mapped register.

.. list-table:: Bound given to each register of a renamed group
   :header-rows: 1

   * - Writer
     - Bound
   * - ``vmv.v.x`` or ``vmv.v.i`` (``ALU_MERGE`` with vm set and a scalar source) at SEW 32, with vstart
       0, vta set and a scalar from -2^18 to 2^18
     - 1
   * - ``scp.vqdot*`` whose superseded registers all have bounds of 29 or less
     - the bound of the register it supersedes plus 1
   * - Every other writer
     - 31

The splat rule needs ta and vstart 0 because tail elements under tu and prestart elements keep their
old values, and SEW 32 because a splat of 0x7fff at SEW 16 reads as 0x7fff7fff at SEW 32. Agnostic
elements are written as all ones, which is -1. A dot product keeps every element it does not update
(inactive, prestart, tail or cut) or sets it to -1, so the old bound plus one covers its whole group.

A dot product whose superseded registers all have bounds of 29 or less ends within 30 x 2^18 of zero and
cannot overflow. ``scp_shadow`` renames it with ``trappable`` clear even when ``dotovf_en`` is set. The
window can then commit it from the cycle after its rename, its clear response leaves without waiting for
its last EG, and ``scp_mac`` runs it without the overflow check. The assertion ``a_bounded_dot`` of
``scp_mac`` checks in every simulation that such a dot product has no overflowing active element.

Because a bound belongs to a physical register and is written only at allocation, rollback only
reloads the flags. Killed registers return to the pool and are given a new bound at their next
allocation, and the committed registers keep the bounds their writers gave them. The rule keeps the
three invariants:

#. No group becomes architectural while an older instruction may still trap. A bounded dot product
   cannot trap, as shown above, so the younger groups that commit behind it do so after every older
   instruction that can still trap has responded, as before.
#. No chained consumer reads an EG before it is written. The rule changes no ready bit. The dot
   product's destination registers are still written EG by EG, and a younger superseder releases them
   only once all four of their ready bits are set, as for a load cleared after its address check.
#. Every shadow slot has one owner and is freed once. The rule changes only the ``trappable`` field of
   the renamed instruction, a table indexed by register and the flags, never the pool, the maps or the
   pending bitmap.

The three invariants are assertions: commit only at the oldest unresponded entry (``scp_seq``), no read
granted before its EG is ready (``scp_vrf``), and every register free, committed, speculative,
superseded and unreleased, or pending, exactly once, each released once (``scp_shadow``). At idle the
pool, the committed map and the pending bitmap hold all 48 registers exactly once, and the pending
bitmap is empty one cycle later, which shows that no register is left behind.

Window status towards decode
----------------------------

``win_unresp`` is set while any instruction in ``scp_shadow`` or ``scp_seq`` has not committed;
``win_busy`` while any has not retired; ``cmt_tag`` is the tag of the oldest instruction that has not
committed (the next tag to be given when there is none). A store sends nothing on AXI until ``cmt_tag``
is not older than its own tag.

An instruction that goes to no unit and cannot trap (``vset{i}vl{i}``, a CSR access, an instruction
that updates no element) is answered by ``scp_issue`` itself, so its response never waits for room in
the window. At decode its response enters a four-entry local queue together with the number of older
instructions that still owe a response from the window. Every response taken from the window lowers the
count of each local entry, and the head entry goes to the response queue, ahead of the window, once its
count is zero. The instruction then still takes its window entry, which commits without a response.
Decode stalls while the local queue is full, and a trap flushes it, since every local entry waiting at
that point is younger than the trap.

A CSR write other than ``vset{i}vl{i}`` waits in decode until ``win_unresp`` is clear and the local queue
is empty. An access to vxsat or vcsr also waits until ``win_busy`` is clear.

Regions, bus errors and idle
----------------------------

``scp_issue`` drives the eight regions to ``scp_lsu`` as ``region_t`` {base, limit, r, w} straight from
its CSR registers, with base and limit counted in 32-byte granules. A region write takes effect at the
end of its decode cycle. Because it waits for ``win_unresp`` to clear, every older load and store has
responded by then and was checked against the old value.

``scp_lsu`` reports a bus error as a registered ``buserr_t`` {valid, write, resp, addr}, valid for one
cycle. When a read error and a write error arrive in one cycle, only the read error is reported.
``scp_issue`` captures the report into ``scpbuserr`` and ``scpbusaddr`` while ERR is clear and drives
``o_irq_buserr`` from ERR.

``o_idle`` is high when ``scp_issue`` holds nothing (issue queue, decode register, local queue and
response queue empty), the window is empty (``win_busy`` clear) and ``scp_lsu`` is idle.

Testbench probes
----------------

The top-level tests observe two internal nets of ``scp_vpu`` to measure timing, and nothing else:
``vrf_wbus`` (``vrf_wr_t [NBANK]``, the write bus of each bank) and ``seq_kill`` (``kill_t``), which is
valid one cycle after the window sends the trap response to ``scp_issue``.

Integer ALU
-----------

``scp_alu`` holds up to four instructions in slots (``scp_alu_slot``) and issues one EG per cycle from
any of them into its pipe (``scp_alu_pipe``), which writes through ``scp_alu_wbuf``. Each slot fetches
its steps in order into a two-entry operand queue, one entry per step, with four operands per entry. A
source or v0 operand that is not yet written waits in its entry and is captured off the write bus in the
cycle it is written. Each port of a slot has one capture path. It serves the head entry, then the other
entry, then the step being fetched, and its bank is chosen from the waiting register alone. An operand
that is written while the path serves another entry is read from its bank in the next cycle instead. The
old destination operand is never captured. It waits for its write and is then read, since it only
supplies tail, prestart, inactive and masked-off elements.

An entry is chained when it captured or waits for a source or v0 operand, or when the last EG of its
vs1 or vs2 group is not yet written. A chained entry gets its reads ahead of older requests, so that it
is complete when the capture comes.

Each read request leaves from a register. Its next value is arbitrated among the slots once for every
slot that may pop its head in the cycle and once for none, and each of these once with the port's
registered request granted and once with it refused. Issue select and then the port's grant pick one of
the outcomes, so the grant passes through a single multiplexer on its way into the request register.

.. list-table::
   :header-rows: 1

   * - Port
     - Use
   * - ``rreq[0]``
     - vs1 EGs
   * - ``rreq[1]``
     - vs2 EGs, and the source of ``vmv.x.s`` ahead of every other request
   * - ``rreq[2]``
     - old destination EGs while ``rd_vd`` is set
   * - ``rreq[3]``
     - v0 EGs of masked instructions

A step is one destination EG, except that a narrowing instruction takes two steps per destination EG
(one per source EG) and a mask-producing instruction one step per source EG. The v0 operand of a step
keeps only the 32-bit window of v0 that holds the mask bits of the step's elements. A mask-producing
instruction therefore merges its mask EG step by step: each step merges its own chunk of mask bits with
the old value and accumulates it, and the step that completes the mask EG writes it with its tail set.
It reads the old mask EG at every body step, and writes the mask EGs past the last body step as all
ones without reading them.

Pipeline
  The select stage works on registered state. A head entry is complete when each of its operands is
  held, was granted a read in the cycle before, or waits for the EG at the head of the unit's own
  write buffer. An operand captured off the write bus counts from the cycle after the capture. The
  oldest slot with a chained head goes first, then a ``vmv.x.s``, then the oldest. A chained head
  keeps this priority after its capture cycle, so that a held pipe or a late read does not hand the
  slot to an older instruction. The chosen step, its decoded lane controls and its operands, with
  scalars replicated and widened halves extended, are registered at the end of the cycle in the
  execute register (see `Execute register`_). The step
  goes on only if its slot is not killed in that cycle and, when it waits for the own write, that
  write is granted in the same cycle. Otherwise the slot keeps its head and the execute register
  stays empty. The kill and the write grant reach only these valid and pop bits, never the operand
  multiplexers. The execute stage computes the EG,
  merges it with the old value through ``scp_mask_elem`` and pushes it into a two-entry write buffer.
  It holds its step while the buffer is full and does not pop in that cycle, and the select stage
  then chooses nothing. The buffer writes in order, except that a chained EG is written ahead of an
  unchained EG of another slot. This covers the case where the older EG lost its bank to an older
  unit, and two lost write ports would miss the chaining target.
Chaining
  An ALU producer writes EG0 in c0 from the head of its write buffer. A dependent instruction that
  waits for that EG is selected in c0 with the EG taken from the buffer head, executes in c1 and is
  written in c2. A narrowing consumer needs the producer's EG1 and is written in c3. The EG of a
  producer in another unit (a load, a multiply) is captured at the end of c0, so the consumer is
  selected in c1 and written in c3.
Datapath
  The EG is computed in four 64-bit lanes, each with one segmented shifter, one split adder and one set
  of result logic, all cut at the element boundaries of the current element width (8, 16 or 32 bits,
  twice SEW for widening and narrowing steps). The adder is the SIMD-split adder of "Implementasi FFT
  Integer FPGA" (section "Penghancur"): one gap bit below each byte either passes the carry on or
  injects the element's carry-in, and a carry-save stage in front adds the extra unit that averaging
  subtraction needs. Left shifts run on the bit-reversed lane through the right shifter. The rounding
  bit, sticky bits and kept bit of a right shift are found from the shift amount beside the shifter
  and enter the adder as the carry-in.
Divider
  Divide and remainder EGs go through one restoring divider (``scp_alu_div``) beside the pipe, one EG
  per SEW + 2 cycles. The divider takes the oldest slot whose head is a divide step with body elements.
  The step stays at the head of its slot until the quotient or remainder is ready, then passes through
  the execute stage like any other step, so the old value and v0 of the EG are read once and held in the
  operand queue. One adder makes the dividend positive in the cycle the divider starts and then runs the
  iterations, in which a negative divisor is added instead of subtracted. The result is negated by a
  second adder, which keeps the start path apart from the path into the execute register.

``rdone`` is reported once a slot has fetched every step and every read it requested has been granted.
Source operands that still wait for a capture are taken off the write bus and never read from a bank,
and the register they come from cannot be released before it is written. An old destination operand
that still waits counts as a read to come. The last EG of an instruction leaves
the write buffer only after its ``rdone`` has been reported. ``done`` follows the write of the last EG,
with ``done_vxsat`` set if an active element saturated. ``vmv.x.s`` reports its ``st`` from the execute
stage. On a kill, every younger slot, the execute register, write buffer entries and the divider drop
their work in the kill cycle.

Execute register
~~~~~~~~~~~~~~~~

The execute register is split between two modules, which load on the same ``i_load`` and form one stage.
``scp_alu_exec``, the module of the four lanes, holds the lane controls, both source operands and the v0
bits of the lanes. ``scp_alu_pipe`` holds the valid bit, the step, its slot and chained flag, a copy of
the slot's fields, the old value and the v0 window of the element policy. Each module is laid out on its
own against the port delays of the block, so the lanes must start at flops. With the register outside
``scp_alu_exec``, its run timed the lanes from port to port, where they need about 1,320 ps against
1,000 ps.

The pipe copies the slot's fields at issue instead of selecting them from ``i_slot_info`` in the execute
cycle. The selection put the element policy on a path from port to port of about 1,240 ps. The copy
equals the slot's own fields for as long as the step is in the pipe, because a slot is freed only when
its last EG leaves the write buffer, and the assertion ``a_info_held`` checks this.

.. list-table:: ALU pipe synthesized alone (``make synth`` and ``make sta``, slow corner, before placement)
   :header-rows: 1

   * - Run
     - Cells
     - Worst setup slack
     - Worst path
     - Worst path from port to port
   * - ``UNIT=scp_alu_exec``
     - 32,146
     - 297.8 ps
     - ``ctrl_r`` through a lane to ``o_sat``, 1,452.2 ps
     - none
   * - ``UNIT=scp_alu_pipe FLOW_VARIANT=whole``
     - 50,035
     - 82.9 ps
     - ``u_exec.ctrl_r`` through a lane and the merge to ``o_write``, 1,667.1 ps
     - ``i_kill`` to ``o_push``, 248.1 ps

The paths from input ports to flops take at most 156.3 ps in ``scp_alu_exec``. The path from the
execute register through the lanes and the merge to the write buffer is one cycle in the unit, so it
is timed in full only in the run of ``scp_alu``. In the run of ``scp_alu_pipe`` that takes
``scp_alu_exec`` as a macro, it starts at the macro's outputs, and the merge adds about 400 ps to the
lanes there. That run has not been made, because it needs the abstract of a laid-out ``scp_alu_exec``.

Multiply unit
-------------

``scp_mac`` executes the integer multiplies, multiply-adds, ``vsmul`` and the three dot products on 32
signed 9 x 9 multipliers, eight per 64-bit lane. It takes one instruction per dispatch into a table of
four, in program order, and works on one destination EG at a time. A fetch pointer walks the destination
EGs of the oldest instruction not yet fetched and places each in a four-entry operand queue, which
requests the EG's operands on the unit's four read ports and captures any operand that is not yet
written from the write bus, as the ALU slots do. The queue head is issued once per pass into the
multiply stage, then the sum stage forms the result, merges it with the old destination value and places
it in a three-entry write buffer. The buffer entries shift towards the head, so the write request is
driven straight from a register.

.. list-table::
   :header-rows: 1

   * - Port
     - Operand
   * - ``rreq[0]``
     - c: the old vd (accumulator and merge value), or vs2 for ``vmadd`` and ``vnmsub``
   * - ``rreq[1]``
     - a: vs2, or the old vd for ``vmadd`` and ``vnmsub``
   * - ``rreq[2]``
     - b: vs1 (not read for ``.vx`` forms, whose scalar is replicated at SEW)
   * - ``rreq[3]``
     - v0

Each port requests the operand of the oldest queue entry that still needs a read. An operand is read only for
EGs that hold a body element, except the old destination value, which is read whenever decode asks for
it (``rd_vd``) because tail, prestart and inactive elements may keep it. A widening form reads a and b
once per source EG. The odd destination EG of each pair is queued with ``reuse`` set and issues with
the a and b values that the even one left in a register at its issue. When vstart leaves the even EG
without a body element, the odd one reads a and b itself.

The three sources of a multiply-add can fall into one bank, which has two read ports. Within one tag
the register file grants a bank by port number, so c is placed on port 0. It is read for every
destination EG, while a widening form requests a and b only for every other one, so a request of a or b
that loses its bank is granted in the next cycle and the queue hides the delay.

A non-widening multiply-add or dot product reads all three for every EG, so the port that loses stays
one EG behind the others until the unit runs dry. The lagging port then reads a different bank from
the other two, and a further conflict can only come where the next register of a group or the next
instruction starts. When the unit starts from idle, the queue holds only the entries that cover the read
latency. A lag that arises at the first EG only delays the start. One that arises later stalls the head
for a cycle in the middle of the instruction, and the entry that the stall adds to the queue then hides
one EG of lag.

Operand queues
~~~~~~~~~~~~~~

The operand queues of ``scp_mac`` and ``scp_rq`` differ only in how their entries are ordered and
dropped, and the rest is shared in ``scp_unit_operands``. ``scp_mac_queue`` keeps a valid bit per
entry and a head pointer. ``scp_rq_queue`` keeps a head pointer and a count, since the entries of a
killed slot are always the youngest. Each queue gives the shared module the entry that a push fills,
the entries that are dropped in the cycle (popped, killed or empty), the order of its entries from
the oldest in the next cycle and the tag of each entry. A dropped entry returns its operands to
``OPERAND_FULL`` unless the push of the same cycle fills it.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Module
     - Instances
     - Contents
   * - ``scp_mac_queue``
     - 1 in ``scp_mac``
     - Entry fields, valid bits, head pointer and the kill of entries.
   * - ``scp_rq_queue``
     - 1 in ``scp_rq``
     - Steps, head pointer, count, the kill of entries and the head operands towards stage A.
   * - ``scp_unit_operands``
     - 1 in each queue
     - State, physical register and EG of every operand, the capture and push decisions and the
       registered read requests, oldest entry first on each port.
   * - ``scp_unit_store``
     - 4 in each queue
     - Operand data of one 64-bit lane.

``scp_unit_operands`` turns each decision into a one-hot select per operand among the four bank
write buses and the port's read data, and every store registers its lane of the selected source.
A capture thus reaches the data registers through the bus compare and one AND-OR level.

Synthesized alone with the stores in place (``make synth UNIT=scp_mac_queue scp_mac_queue_MACROS=``
and the same for ``scp_rq_queue``), the MAC queue has 35,922 cells and the RQ queue 32,550. Each MAC
store has 7,456 cells and each RQ store 5,720, which leaves 6,098 cells in the rest of the MAC queue and
9,670 in the rest of the RQ queue. The worst setup slack of each queue alone at the slow corner
(``make sta`` with the same ``UNIT``) is 465.6 ps for the MAC queue, on the path from ``i_push_eg`` to ``o_reading``, and
806.8 ps for the RQ queue.

Multiply array
~~~~~~~~~~~~~~

Every operand byte is widened to 9 bits, with its sign bit taken from the top byte of a signed element and
zero otherwise, so one 9 x 9 signed multiplier serves signed and unsigned bytes alike. Multiplier m sits
under byte m of the EG. In pass p it multiplies byte m of the a operand by byte p of the b element that
contains byte m, so one pass forms the product of every a element with one byte of its b element. A wide
product is the sum of these partial products, each shifted by its byte weight, in the way a wide
multiplier is built from narrow DSP products in *Implementasi FFT Integer FPGA*, section "Implementasi
pengganda lebar". The dot products use the same array with byte m of a multiplied by byte m of b and no
shift.

.. list-table::
   :header-rows: 1

   * - Instruction
     - Passes per destination EG
     - Multipliers used
   * - SEW 8, and every dot product
     - 1
     - 32
   * - SEW 16
     - 2
     - 32
   * - SEW 32
     - 4
     - 32
   * - Widening at SEW 8
     - 1
     - 16
   * - Widening at SEW 16
     - 2
     - 16

A destination EG with no body element takes one pass. Consecutive instructions follow each other without
a gap, so the unit writes one EG per cycle at SEW 8 and for the dot products, one per two cycles at SEW
16 and one per four cycles at SEW 32.

Between the multipliers and the final add every element is held at twice its destination width, which
covers the full product of ``vmulh``. The multiply stage places the 32 products in four rows of this
layout and adds two more rows. In the first pass of an EG these are the addend and zero, and in every
later pass they are the sum and carry rows that the pass before left in the stage register, so the
running sum of the passes is kept in carry-save form. The extra rows come from registers and operand
selects and enter at the first of three carry-save levels, which reduce the six rows to the sum and
carry rows of the stage register. The sum stage adds these two rows in one split carry-propagate adder
per 64 bits with a gap bit below every 16 bits and picks the result bits. Carries into the lowest bit of
an element are dropped at every level, so the elements never disturb each other.

.. list-table::
   :header-rows: 1

   * - Instructions
     - Addend (first pass)
     - Result bits of the double-width sum
   * - ``vmul``, ``vwmul*``
     - none
     - low half
   * - ``vmulh``, ``vmulhu``, ``vmulhsu``
     - none
     - high half
   * - ``vmacc``, ``vmadd``, ``vwmacc*``, ``scp.vqdot*``
     - c
     - low half
   * - ``vnmsac``, ``vnmsub``
     - inverted c
     - low half, inverted
   * - ``vsmul``
     - 2^(SEW-2) under rnu and rne
     - bits 2 x SEW - 2 to SEW - 1

The subtracting forms use c - x = ~(~c + x), so no carry-in is needed. ``vsmul`` clears the result's
lowest bit under rne when the discarded bits of the sum are all zero (a tie), and sets it under rod when
they are not. The two top bits of the sum differ only for the most negative value squared, which
saturates to the largest positive value and sets vxsat if the element is active.

``scp_mac_mul`` holds the multipliers, the carry-save levels, the stage register and the
carry-propagate adder, and ``scp_mac_sum`` holds only the pick of the result bits, the saturation and
the overflow flags. Both are laid out alone against the port delays of the block, so the stage register
and the adder behind it sit in one module, and the only path from port to port is the result pick in
``scp_mac_sum``.

.. list-table:: Sub-modules synthesized alone (``make synth`` and ``make sta`` with ``UNIT`` set)
   :header-rows: 1

   * - Module
     - Cells
     - Worst setup slack
     - Worst path
   * - ``scp_mac_mul``
     - 43,695
     - 94.5 ps
     - ``i_sew`` through the multipliers and the carry-save levels into the stage register
   * - ``scp_mac_sum``
     - 3,573
     - 635.8 ps
     - ``i_total`` to ``o_result``, 364.2 ps from port to port

In ``scp_mac_mul`` the worst path from the stage register through the adder to ``o_total`` has
135.7 ps of slack. The synthesis maps that adder for area, because its delay target is the clock
period and it does not see the delays on the ports, so the path takes 1,614 ps. The result pick and the
merge follow it in the same cycle, so this path is checked in the timing of the whole unit below.

Dot-product overflow
~~~~~~~~~~~~~~~~~~~~

By the bit-growth rule of *Implementasi FFT Integer FPGA*, section "Kedalaman sampel input sedikit",
each addition can add one bit. A product of two 9-bit values needs 17 bits, the sum of four such products
19, and the accumulator plus that sum at most 33 bits, so the 64-bit element sum is exact and an element
overflows exactly when its bits 32 and 31 differ. This holds for the most negative byte times itself in
every form. With ``dotovf_en`` clear the low 32 bits are written and nothing else happens.

With ``dotovf_en`` set the instruction is ``trappable``, unless ``scp_shadow`` has cleared that flag
because the accumulator bound rules out an overflow (see `Accumulator bounds`_). The sum stage looks
only at active elements (``scp_mask_elem`` output, so prestart, tail and inactive elements never overflow). The first EG with an
overflowing active element is written with its new values below that element and old values from it on,
including tail elements, and the ``st`` report carries cause 25, tval 0 and the element index. Every
later EG of the instruction is written with its old value. If no element overflows, the ``st`` report is
clear. Either report leaves the unit in the cycle after the sum stage of its EG, which is the earliest
cycle in which that EG can be written.

Timing and reports
~~~~~~~~~~~~~~~~~~

All operands of an EG are requested together. With the reads granted in cycle c the data arrives in c+1
and is multiplied, the sum stage runs in c+2 and the write request leaves the buffer in c+3. The issue
of a pass waits until the write buffer can hold every final pass in flight, so the pipe never stalls
after issue. ``rdone`` is reported once every EG of the instruction is in the queue and none of its
operands still waits for a read grant. ``done`` follows the grant of the last EG write. In a kill cycle the
unit drops younger instructions from the table, the queue, the multiply stage and the write buffer, and
pushes nothing into the queue.

Synthesized alone (``make synth UNIT=scp_mac scp_mac_MACROS= scp_mac_queue_MACROS=``, then
``make sta UNIT=scp_mac``), the unit has 107,085 cells and meets the 2,500 ps clock at the slow corner
with 89.5 ps of slack. The worst path runs from the read data through the head pick, the multipliers
and the three carry-save levels into the stage register. The paths from the stage register through the
adder and the result pick have 352.7 ps of slack into the vxsat flags of the instruction table and
421.1 ps through the merge into the write buffer. The unit has not been laid out. These figures were
taken without the register that keeps a and b for the odd half of a widening step (512 flops) and its
select at the head, which have not been synthesized. That select comes before the read-data select in
the RTL, off the path from the read data.

Requantize unit
---------------

``scp_rq`` executes ``scp.vrq`` in one pass over its register groups. It reads one input EG per
cycle from each of the accumulator group (vs2), the multiplier group (vs1) and the shift group
(``pvs3``), and turns the eight int32 elements of the EG into eight int8 results. Four input EGs fill
one output EG, which is merged with the old destination value and written from a two-entry write
buffer. Two instructions can be in the unit at once, one still fetching and one draining the pipe, so
back-to-back instructions keep the rate of one input EG per cycle.

Fetch
  The oldest instruction that has not fetched all its steps sends one step per cycle into a
  three-entry operand queue. A step is either an input EG with body elements (input EGs wholly below
  vstart or at or past vl are skipped), an output EG without body elements, or a read of v0 EG 0 that
  a masked instruction makes before its first step. Each queue entry holds its operands on four
  ports, read from the register file or captured from the write bus as in the ALU. An operand that is
  not ready when its step enters the queue waits for its EG on the write bus. While the accumulators
  are chained, the third entry fetches the multiplier and shift EGs two cycles before they are
  needed, so one lost read arbitration against an older unit costs no cycle.
Stage A
  All four 17 x 17 partial products of each element. The accumulator and the multiplier are split
  into a signed high half and a low half with a zero sign bit, as in the wide multiplier of
  *Implementasi FFT Integer FPGA*, section Implementasi pengganda "lebar". The operand pair
  -2^31 x -2^31 is flagged here. Each element has its own ``scp_rq_mul``, which also holds the stage A
  register of its element.
Stage B
  A 4:2 compressor and a compound adder. The result keeps product bits 62 to 31, as in the sections
  Pemotongan kedalaman bit dari atas and Pemotongan bit dari bawah of the same article. Bit 63
  differs from bit 62 only for -2^31 x -2^31, which the article avoids by never using the most
  negative coefficient. Here that pair is allowed and is saturated to 2^31 - 1 from the stage A flag.
  The low 31 bits give the carry into bit 31 and the vxrm rounding bit, and these pick the sum, the
  sum + 1 or the sum + 2 of the high bits. Each element has its own ``scp_rq_sum``, which also holds
  the stage B register of its element.
Stage S
  The arithmetic shift by the low five bits of the shift element, with its rounding bit as the
  carry-in of a 34-bit add of the zero point. The sum cannot overflow, so the vsadd saturation and both
  vnclip steps reduce to one clamp of the sum to -128..127. Operand ranges are not limited in advance,
  unlike the fixed-point FFT of *FFT Algoritmalarının FPGA Üzerinde Gerçeklenmesi*, section 4.2.2, so
  the adder is wide enough for any zero point. The shift, add and clamp of each element are in its
  own ``scp_rq_clip``. The stage then applies the element policy through
  ``scp_mask_elem``, finds the first saturating active element, merges the result bytes with the old
  destination EG and pushes the output EG into a two-entry write buffer. This is ``scp_perm_wbuf``,
  the write buffer of ``scp_perm`` and ``scp_mask``. The last write of an instruction always belongs
  to the oldest slot, because slots finish in order.

.. list-table:: Pipeline, counted from a source EG on the write bus in cycle c
   :header-rows: 1

   * - Cycle
     - Work
   * - c
     - The operand queue captures the EG.
   * - c+1
     - Stage A.
   * - c+2
     - Stage B.
   * - c+3
     - Stage S, the output EG enters the write buffer.
   * - c+4
     - Write request, granted in the same cycle when the bank is free.

A source EG read from the register file is granted one cycle earlier than it would be captured, so
the latency from read grant to write grant is 4 cycles. Behind a producer that writes one accumulator
EG per cycle from c0, the first output EG is written in c7 (``make test``, unit testbench batches
``chain_lmul1``, ``chain_lmul4`` and ``chain_lmul8``). The producer's own write of its EG 7 falls in
c7, and when both writes go to one bank the older producer wins and the output EG is written in c8
(batch ``chain_bank_conflict``). The pipe stops only while stage S holds an
output EG and the write buffer is full. Two LMUL 4 instructions dispatched back to back, 32 input EGs
in all, finish 38 cycles after the first dispatch (batch ``throughput``).

``make synth UNIT=scp_rq scp_rq_MACROS= scp_rq_queue_MACROS=`` followed by ``make sta UNIT=scp_rq``
gives 114,541 cells and a worst setup slack of +426.1 ps at the slow corner, on the path from the read
data through the head of the operand queue and stage A into the stage A register. The operand queue is
28% of the unit's area and the eight multiplier blocks 43%.

.. list-table:: Read ports
   :header-rows: 1

   * - Port
     - Use
   * - ``rreq[0]``
     - accumulator EGs (vs2)
   * - ``rreq[1]``
     - multiplier EGs (vs1)
   * - ``rreq[2]``
     - shift EGs (``pvs3``)
   * - ``rreq[3]``
     - v0 EG 0, then the old destination EG of each output EG when ``rd_vd`` is set

Saturation and traps
  An element saturates when the multiply, the zero-point add or either narrowing saturates. Only
  active elements count. With ``rqsat_en`` clear, saturation sets ``done_vxsat``. With it set, the
  first saturating active element is reported on ``st`` with cause 24, tval 0 and its index in
  ``st_elem``, and the instruction reports ``done_vxsat`` clear. Elements from the trapping element
  on are cut and keep their old values, including the rest of the output EG being assembled. The unit
  goes on writing every remaining output EG as a copy of the old destination EG and then reports
  ``done``. Steps fetched after the trap read no sources. An instruction with ``rqsat_en`` set that
  does not saturate reports a clear ``st`` when its last step leaves stage S.
Reports
  ``rdone`` is reported when the last step leaves the operand queue. Every read of the instruction,
  including the old destination EGs that cut elements need, is made by then, because decode sets
  ``rd_vd`` for every trappable instruction. ``done`` follows the write grant of the last output EG.
Kill
  In the kill cycle, instructions younger than the kill tag leave their slots, and their steps leave
  the operand queue, stages A and B, and the write buffer. No report of a killed instruction is
  registered from that cycle on.
In place
  An instruction with vd equal to vs2 needs no special handling. Renaming gives vd new registers, so
  the old destination registers that the cut, prestart, inactive and tail elements are merged from are
  the first registers of the old vs2 group, and they are not released before the unit reports
  ``rdone``. After a trap at element i the committed vd holds the results below i and the old
  accumulator bytes from byte i on, which is where every accumulator from element i on lies, so the
  resumed instruction reads them through the committed map. Prestart elements of its first input EG
  are computed from result bytes but are not active, so they neither saturate nor reach vd.

Permutation unit
----------------

``scp_perm`` takes one instruction at a time from its dispatch port. A step planner
(``scp_perm_plan``) turns the instruction into steps, one per cycle. A step names up to four EG reads and at most one destination EG,
and waits in a four-entry fetch queue (``scp_perm_fetch``) until its reads have returned. Each read port
sends one request per cycle from a register, for the oldest step that still needs that port. A request
waits in the register-file arbiter until its EG is ready, so the unit never captures from the write bus.
A step leaves the queue when all its operands are held, passes a datapath stage (``scp_perm_exec`` and
the element policy of ``scp_mask_elem``) and a merge stage, and reaches a two-entry write buffer
(``scp_perm_wbuf``). The queue, both stages and the write buffer advance together whenever the write
buffer has room. Dispatch is accepted again in the cycle after the last step of the previous instruction
has been planned.

``scp_perm_exec`` contains the datapath stage together with the register that ends it. The slide
funnel (``scp_perm_slide``), the gather sweep (``scp_perm_gather``) and the compress network
(``scp_perm_compress``) each register their own result. ``scp_perm_exec`` itself registers the step
kind and the one word that a splat, ``vmv.s.x`` or a reduction head writes to every element, and
selects the stage result by the registered kind. This select therefore sits at the start of the merge
stage, and each part of the crossbar ends in a register when it is laid out alone.

Synthesized alone with the gather in place (``make synth UNIT=scp_perm_exec scp_perm_exec_MACROS=``),
the crossbar has 43,434 cells, of which 27,152 are in the gather, 7,044 in the compress network, 6,718
in the slide funnel and 2,520 in ``scp_perm_exec`` itself. Its worst setup slack alone at the slow
corner (``make sta UNIT=scp_perm_exec``) is 357.8 ps, on the path from the step input through the
compress network. The whole unit with every part in place
(``make synth UNIT=scp_perm scp_perm_MACROS= scp_perm_exec_MACROS=``, then ``make sta UNIT=scp_perm``)
has 113,925 cells and 583.7 ps of worst setup slack, on the path from the head pointer of the fetch
queue through the compress network.

.. list-table::
   :header-rows: 1

   * - Port
     - Use
   * - ``rreq[0]``
     - vs2 EGs: reduction sources, the lower EG of a slide pair, gather and compress sources
   * - ``rreq[1]``
     - vs1 EG 0 of a reduction, the upper EG of a slide pair, gather indices, the compress selector
   * - ``rreq[2]``
     - old destination EGs, and the second index EG of ``vrgatherei16.vv`` at SEW 8
   * - ``rreq[3]``
     - v0

.. list-table::
   :header-rows: 1

   * - Instructions
     - Steps
   * - Reductions, ``vmv.s.x``
     - Destination EGs 1 to 3 (tail), then for a reduction one step per source EG below vl, then EG 0
   * - Slides
     - One step per destination EG, reading the two source EGs that its elements come from
   * - ``vrgather.vx``, ``vrgather.vi``
     - One step per destination EG, reading the single source EG that the index selects
   * - ``vrgather.vv``, ``vrgatherei16.vv``
     - For each destination EG with a body element, one step per source EG, the last of which also writes,
       and one step for every other destination EG. ``vrgatherei16.vv`` at SEW 8 writes in a step of its
       own after the sweep, because its second index EG takes the old-value port.
   * - ``vcompress.vm``
     - One step per source EG below vl, then one per destination EG not yet written

Reductions
~~~~~~~~~~

Every element of a source EG is widened to 32 bits, sign-extended for ``vredmin``, ``vredmax`` and
``vwredsum`` and zero-extended otherwise, and inactive or tail elements are replaced by the identity of the
operation. ``scp_perm_reduce`` combines the 32 values in a tree with one level per pipeline stage and
then folds the tree result into an accumulator that starts from vs1[0]. The result is truncated to the
destination width. The EG 0 step waits at the head of the fetch queue until the result is valid, and the
next instruction's steps wait behind it, so the reduction pipeline holds one instruction at a time.

Slides
~~~~~~

An offset of r elements within an EG and q whole EGs is split at dispatch. Destination EG d takes source
EGs d - q - 1 and d - q for a slide up (d + q and d + q + 1 for a slide down) through a 64-byte funnel. A
source EG outside the vs2 group is not read and counts as zero. Offsets at or above VLMAX are detected on
the full 32-bit value: ``vslideup`` then writes no body element, and ``vslidedown`` writes zeros.
``vslideup`` keeps the old value of every element below its offset by raising the policy vstart to
min(max(vstart, offset), vl). ``vslidedown`` zeroes the elements whose source index reaches VLMAX.
``vslide1up`` and ``vslide1down`` are slides by one with x[rs1] placed in element 0 or element vl - 1.

Gathers and compress
~~~~~~~~~~~~~~~~~~~~

A ``vrgather.vv`` step compares every index of destination EG d with the source EG being swept and keeps
the matching elements in an accumulator of the merge stage. An index at or above VLMAX matches no source
EG, so its element stays zero. ``vrgather.vx`` and ``vrgather.vi`` read only the source EG that holds the
selected element, or none when the index is out of range. No step searches for an index.

A ``vcompress.vm`` step packs the selected elements of one source EG to the bottom of an EG and counts
them. Each selected element moves down by the number of unselected elements below it, in five shift
stages that take one bit of that distance each, lowest bit first, so no two elements ever meet. The merge stage appends them to a carry register, and whenever the carry reaches a full EG that EG
is written. Once the last source step has passed the merge stage, the planner resumes at the first
destination EG that has not been written and writes the partly filled EG and the tail.

Reports and kills
~~~~~~~~~~~~~~~~~

``rdone`` is reported when the last step of an instruction leaves the fetch queue, since every read of
the instruction belongs to one of its steps. ``done`` is reported when the last entry of the instruction
leaves the write buffer. Every step that writes or is the last of its instruction enters the write
buffer, so an instruction whose last destination EG was written by an earlier step still reports
``done`` in order. The unit reports no status. On a kill, the planned instruction, queue entries, stage
registers, reduction pipeline entries and write-buffer entries with younger tags are dropped in the kill
cycle. The write buffer and the report register are in ``scp_perm_report``, which ``scp_mask`` uses as
well.

Mask unit
---------

``scp_mask`` uses the same step planner structure, fetch queue and write buffer as ``scp_perm``, with two
stages between them. The policy stage applies the element policy of ``scp_mask_elem`` and the logical
operation and registers them with the merge value of the old destination EG. The result stage forms the
prefix, count and merged EG and pushes it into the write buffer. Both stages and the write buffer advance
together whenever the write buffer has room. Mask-register destinations (logical instructions, ``vmsbf.m``,
``vmsif.m``, ``vmsof.m``) take four steps, one per EG of the destination register, and their tail bits are
written as ones. ``viota.m`` and ``vid.v`` take one step per destination EG. ``vcpop.m`` and ``vfirst.m``
take one step per mask EG below vl and write nothing.

.. list-table::
   :header-rows: 1

   * - Port
     - Use
   * - ``rreq[0]``
     - vs2 EG
   * - ``rreq[1]``
     - vs1 EG of a logical instruction
   * - ``rreq[2]``
     - old destination EG
   * - ``rreq[3]``
     - v0

The count of ``vcpop.m`` and ``viota.m`` and the found flag of ``vfirst.m`` and the set-first
instructions run across steps in registers of the result stage, cleared by the first step of each
instruction. A step adds the population count of its active bits, or for ``viota.m`` the prefix counts of
its E mask bits, to the running count. ``vmsbf.m``, ``vmsif.m`` and ``vmsof.m`` find the first set bit of
an EG with a prefix OR. ``vcpop.m`` and ``vfirst.m`` report their result through ``st`` with
``st_data`` from the last step, and then ``done`` from the write buffer. ``rdone`` and kills are handled
as in the permutation unit, through the same ``scp_perm_report``.

Load-store unit
---------------

``scp_lsu`` keeps up to 16 dispatched loads and stores in an instruction table in program order.
Six pointers walk the table: the address check, the read-address generator, the old-value fetch, the
load drain, the out-of-order load drain and the store path. Each pointer passes over entries of the other kind, so loads and stores
proceed independently of each other except where their byte ranges meet. The table is built from
flip-flops, because every pointer reads it. Its entries are held in four banks of four entries
(``scp_lsu_table_bank``), and entry i is slot i mod 4 of bank i / 4. A bank keeps the access fields
(206 bits per entry), the physical register numbers (144 bits per entry) and the read order of its
entries. It returns the entry at the slot of each of the seven readers (the six pointers and the
head) and compares the byte range of each of its entries with the ranges at the read-address and
store pointers. ``scp_lsu_table`` picks among the banks by the upper two index bits and keeps the
pointers, the per-entry flags and every ordering decision. Unit-stride, mask,
whole-register and fault-only-first accesses move whole 32-byte beats through these pipelines.
Strided, indexed and segment accesses (element accesses) are run one element per cycle by the element
engine ``scp_lsu_elem``. An entry leaves the table from its head once a load has written its last EG,
or once a store has sent its last beat and received its last B response, and once both its reports
have been sent.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``scp_lsu_table``, ``scp_lsu_table_bank``
     - dispatch, the pointers, load and store ordering, the start of the element engine, and the
       entries in four banks
   * - ``scp_lsu_check``, ``scp_lsu_check_range``
     - the address check and its stepper, and the strided and indexed range checks
   * - ``scp_lsu_rob``, ``scp_lsu_drain``
     - read bursts with the reorder buffer, and the load drain
   * - ``scp_lsu_st``
     - the store path
   * - ``scp_lsu_elem``, ``scp_lsu_elem_addr``, ``scp_lsu_elem_bus``
     - the element engine's sequence and merge, its element walk and address stage, and its AXI side
   * - ``scp_lsu_report``
     - ``rdone``, ``done``, ``st`` and bus-error reports
   * - ``scp_lsu_port``, ``scp_lsu_slice``, ``scp_lsu_wbuf``
     - the AXI channels and the register-file write port, each leaving from a register
   * - ``scp_lsu_fetch_entry``, ``scp_lsu_fetch_elem``
     - a read queue on one register-file port, for old values, masks, indices or store data. Both
       hold one ``scp_lsu_fetch`` and only set the width of its mark. The four queues of ``scp_lsu``
       (one per port) mark their entries with the table index, and the three of ``scp_lsu_elem`` with
       one bit.
   * - ``scp_lsu_region``
     - the compare of a granule range with the eight regions, used by the checks and the element engine

The table is split so that it can be laid out. Synthesized whole
(``make synth UNIT=scp_lsu_table FLOW_VARIANT=whole``), it had 86,676 cells as one module and has
97,587 cells with its banks, of which 18,601 are its own and 19,667 to 19,898 are in each bank. The
four banks are identical, so one layout run serves all of them.

.. list-table:: Table parts synthesized alone (``make synth`` and ``make sta`` with ``UNIT`` set)
   :header-rows: 1

   * - Run
     - Cells
     - Worst setup slack
     - Worst path from port to port
   * - ``scp_lsu_table_bank``
     - 20,081
     - 567.1 ps
     - ``i_st_lo`` to ``o_meets_st``, 432.9 ps
   * - ``scp_lsu_table`` (``FLOW_VARIANT=whole``)
     - 18,601 of its own
     - 193.5 ps
     - ``i_res_idx`` to ``o_res_early``, 565.8 ps

A sub-module run leaves 1,000 ps between an input port and an output port. The worst such path of
``scp_lsu_table`` reads the early flag of a checked entry from its bank. The run of
``scp_lsu_table`` with the bank abstract as a macro needs the layout of the bank first and has not
been run.

A load or store is written at the tail pointer. A kill sets the tail to the head plus the entries it
keeps at the end of the kill cycle, so the count of kept entries reaches only registers. Nothing is
dispatched to the unit while ``kill`` is valid. In that cycle the window holds only the trapping
instruction and older ones, and all of them have responded. Every load and store can trap, so it
responds only after its address check, which follows its dispatch. Two assertions check that no
dispatch comes while ``kill`` is valid and that every dispatch goes to the head plus the kept
entries. When the index was formed as the head plus the kept count in the same cycle, its path from
``i_kill`` to ``o_disp_idx`` took 1,169.0 ps.

Address check
  At dispatch the unit computes the byte range of the body elements (vstart to evl). The checker works
  on a copy of the entry at its pointer, taken from the table one cycle ahead, so that the table read
  and the region compare sit in different cycles. The copy is not used in the cycle after the pointer
  moves, so the checker takes at most one entry every two cycles. In the second cycle after dispatch
  ``scp_lsu_check`` compares the whole range against the eight regions and tests the base for
  alignment. If the range lies inside one region that permits the access and the base is aligned, the
  instruction is clear, and the ``st`` report leaves 3 cycles after dispatch. Otherwise the
  checker steps from vstart one granule per cycle. A step covers the elements up to the end of the
  current 32-byte granule and never crosses a 256-element group of v0, so it holds at most 32 elements.
  The checker stops at the first active element that is misaligned, lies at or past 2^32, or lies in
  a granule that no region permits. The stepped address carries a 33rd bit for this, taken from the
  dispatch sum of base and vstart. For a masked access it reads the v0 EG it needs through the load
  mask port, and only once that EG is written, because v0 may come from a load that is still draining
  through the same queue. A fault shortens the access to the beats below the one that holds the
  faulting element. No beat at or past 2^32 is read or written, even for inactive elements, so a range
  that runs past 2^32 ends at 0xFFFFFFFF and one that starts there is empty.
Reads
  ``scp_lsu_rob`` cuts the range of a checked load into INCR bursts at 256-byte boundaries, so no burst
  is longer than eight beats or crosses 4 KB. Each burst takes a free ARID, one of 16, and a free slot
  of eight rows in the 256-row reorder buffer, which has 32 slots. A table maps each ID in use to its
  slot, and beat b of the burst is stored in row (slot, address bits [7:5]). R data is always accepted.
  The ID is free again once the last beat has arrived, but the slot is held until the drain has read
  it. A burst that returns late therefore holds only its own slot, while the other IDs keep the memory
  busy. A queue of slot numbers in program order (the drain order) lets the drain read the rows in
  order, one beat per cycle, and frees each slot after its last row is read. The table records for
  each load the drain-order position of its first burst, so burst k of that load sits at that position
  plus k. A slot drained out of order is marked drained and stays in the queue. When it reaches the
  head it leaves without a read, one slot per cycle, and the in-order drain waits until the head holds
  a slot it has not read. A slot whose load is killed is freed once its last beat has arrived, never
  from the head, and the drained mark of a slot is cleared when the slot is allocated, so no slot is
  freed twice or leaves unread.

  An R beat with SLVERR or DECERR is reported as a bus error one cycle after it is written into the
  reorder buffer, and the element engine reports its R beats the same way. Read errors are therefore
  captured in arrival order, whichever sequencer drains the beat and even if its load has been killed.
  A read error is reported ahead of a write error in the same cycle, and the status register keeps the
  first error until software clears it.
Drain
  ``scp_lsu_drain`` walks the beat positions of a load and forms each destination EG from two
  consecutive beats rotated by the base address bits [4:0]. It merges the EG with the old destination
  value and v0 through ``scp_mask_elem`` and writes it from a four-entry write buffer. The old value of
  an EG is read only when one of its elements keeps its old value (prestart, masked off under ``mu``,
  tail under ``tu``, or cut by a trap).

  A load that reads no old value and no mask is marked bare at its check. This holds for an unmasked
  load with vstart 0 that is not cut by a trap and whose tail is agnostic or empty, which is the same
  rule as for reporting ``rdone`` at the check. A bare load queues nothing for the old-value and mask
  ports, so it can be drained by either of two sequencers. The in-order sequencer follows the drain
  pointer over every load. The out-of-order sequencer follows its own pointer, which stops at the
  first bare load younger than the drain pointer whose bursts have all been requested. It works from a
  copy of that entry taken one cycle after the pointer arrives, so the table read stays off its
  reorder-buffer lookup. The two sequencers share the merge stage, the reorder-buffer read port and
  the write buffer, and each keeps its own beat position and previous beat for the rotation. An owner
  register gives the stage to one of them per cycle and also selects the reorder-buffer read address.
  It passes to the out-of-order sequencer after a cycle in which the in-order one could not advance
  and the other could, for example because the next beat of the older load had not arrived. The
  out-of-order sequencer keeps the stage until it has written its load or cannot advance, so each
  switch costs one cycle per load rather than one per late beat, and the older load waits for at most
  one younger load. Within a load the EGs are still written in increasing order, exactly once each. A load
  drained out of order is marked in the table, and the drain pointer passes over it.

  Both start conditions compare the drain pointer of the current cycle with the out-of-order pointer,
  not with the copy. When the drain pointer reaches the copied load, the in-order sequencer takes it
  only if the out-of-order one has not started it, and the out-of-order one goes on only if it has, so
  a load never has two sequencers. A copy is used only if its entry was not killed in the cycle the
  copy was read and the pointer has stayed on the entry since. A kill stops either sequencer whose
  load is younger than the killed tag in the kill cycle itself, and the write buffer drops the killed
  writes. The drained-ahead mark of an entry, like the element engine's started mark, is cleared at
  dispatch and at reset.

  Each beat in the merge stage carries the sequencer that advanced it, with its tag, table index,
  destination register and element context, and each sequencer keeps its own previous beat for the
  rotation. An owner switch therefore changes only the next reorder-buffer read. Element accesses are
  never marked bare, and neither they nor loads without bursts are taken by the out-of-order
  sequencer, whose pointer passes over them.
Register-file writes
  The writes of the drain and of the element engine pass through ``scp_lsu_wbuf``, an output register
  with a skid entry, so ``wreq`` leaves from a register and the grant reaches only the buffer. The
  buffer takes a write when its skid entry is free and drops writes of killed tags. A load reports
  ``done`` only once its last write has left the buffer, because the window may hand its tag to a new
  instruction after ``done``.
AXI channels
  ``scp_lsu_port`` passes each of the five channels through ``scp_lsu_slice``, a register slice with
  a skid entry, so that no AXI input reaches a macro or control state and every valid and ready output
  leaves from a register. AR, AW and W leave one cycle after the unit forms them, and R and B beats
  are taken into the unit one cycle after their handshake. R and B are never held, so the slices keep
  one beat per cycle on every channel. While the element engine runs, it owns the read channels
  (loads) or the write channels (stores), and the owner changes only while its slices are empty.
Stores
  ``scp_lsu_st`` starts a store once the response of every older instruction has been decided
  (``cmt_tag``). It reads the store data and v0 EG by EG, rotates them into beats with byte strobes for
  the active body elements below the fault, and sends the bursts on AWID 0. W beats are sent as soon as
  they are formed, before or with their AW, in AW order. The limit of eight outstanding writes counts AW
  against B.

.. list-table::
   :header-rows: 1

   * - Port
     - Use
   * - ``rreq[0]``
     - old destination EGs of loads
   * - ``rreq[1]``
     - v0 of loads, shared with the address check
   * - ``rreq[2]``
     - store data EGs, and indices of element loads
   * - ``rreq[3]``
     - v0 of stores, v0 of element accesses and indices of element stores

Element accesses
~~~~~~~~~~~~~~~~

The bounding range of a strided or unit-stride segment access runs from the lower to the higher of
base + vstart x stride and base + (evl - 1) x stride, plus the segment size less one. The address check
copies its operands out of the table as it leaves idle and computes the range in three registered steps
(two 11 x 32 multiplies, the four adds, then the region compare), so the ``st`` report of such an access
leaves 6 cycles after dispatch when the checker is free. The check clears the access only when this
range lies inside one permitting region and between 0 and 2^32 - 1, and base and stride are both
multiples of the element size.

An indexed access is checked one index EG per cycle. The checker reads the index EGs that hold body
elements (vstart to evl) through the load mask port, each once it is written, and reduces the body
indices of each EG to their minimum and maximum. The first cycle reduces each 32-bit slot at the index
width, the next two each halve the eight slots, and the fourth forms base + minimum and base + maximum +
segment size - 1 for the two candidates left and keeps the wider range. The fifth compares that range
with the regions. The access is
cleared only when every EG range lies inside one permitting region and below 2^32, and base and every
body index are multiples of the element size. The mask is not read for this check, so inactive body
elements take part in it. An EG holds at most 32 indices, so an access of n index EGs reports its
``st`` about n + 9 cycles after the checker takes it.

Every other element access is checked element by element by the engine and reports its ``st`` from
there.

The engine runs an element access only at the head of the table, from a copy of the entry taken one
cycle before it starts, once the unit-stride paths it shares have drained: the reorder buffer, the drain and the old-value queue for a load, the store path for a
store. While it runs it owns the AXI read channels and ``rreq[0]`` and the write port (loads), or the
AXI write channels (stores), and ``rreq[2]`` and ``rreq[3]`` in both cases. The read ports are switched
by two registers of the engine, one for ``rreq[0]`` of a load and one for ``rreq[2]`` and ``rreq[3]``,
which are loaded from the engine's next state. In the cycle the engine starts, ``rreq[0]`` of a load is
switched by the table's start register instead. The same registers steer the grants and read data
back, so no port select is decoded from the engine state. The pointers of the load
pipelines stop at an element load until it has written its last EG, and the store pointer stops at an
element store until its last B response. For ordering, an element access is treated as covering all
memory.

An access goes through up to three phases:

#. The mask. For a masked access the v0 EGs up to evl are read into the engine (at most four).
#. The element check, for an access that the address check did not clear. Segments are walked in order
   from vstart, every field of an active segment in turn, and the address of each is tested for
   alignment and against the regions. The first fault ends the walk, and the segment number becomes the
   cut. A fault at segment i > 0 of a fault-only-first load trims vl to i instead.
#. The access. A store waits for ``cmt_tag`` as in the store path, then walks the active segments below
   the cut in order and sends each field as one single transfer on AWID 0, its data read from the EG
   that holds it. A load walks its destination field by field and EG by EG, sends one read per active
   body element below the cut, and writes each EG once all its reads have returned, merged with the old
   value through ``scp_mask_elem``.

The element address is base + i x stride + f x EEW/8 for element i and field f, with the stride of a
unit-stride segment access being the segment size, or base + index[i] + f x EEW/8 for an indexed access
(the index zero-extended from its EEW). The engine forms it 44 bits wide from a signed product, so an
element below 0 or at or past 2^32 is found and faults. Misalignment is tested on the low bits, which
are the same modulo 2^32, and takes precedence. In the element check each address is registered and
compared with the regions in the next cycle, and the elements that leave in the meantime are discarded
when a fault is found. A descriptor queue of four entries separates the element walk, which requests the index and
data EGs, from the address stage, which waits for them. Each read in flight takes the next of 16 ARIDs in
turn, and its data is parked under its ID, so responses can return in any order and are taken into the
EG in issue order. The engine holds at most 16 reads and 8 writes outstanding.

A kill of the running access stops the walk in the kill cycle, and no element read or check leaves after
it. An EG completed in the kill cycle is dropped from the engine's write register, because the write
buffer behind it refuses a killed write only while the kill is valid and would see this one a cycle
later. The engine then waits in an abort state until every read it has sent has returned, its read
queues are empty and the AR channel is idle. The responses taken in that state are discarded, and the count
of reads sent for the open EG and the count of responses taken into it are cleared, so that no response
of the killed access is merged into an EG of the next one. The engine becomes idle, and gives up the
channels, only after the abort state, so an ARID is never used again while a response for it can still
come.

Reports
~~~~~~~

``rdone`` and ``done`` are separate events. A load reports ``rdone`` in the cycle after its address
check when it reads no old value and no v0: it is unmasked, has vstart 0, does not trap, and has no
tail or a tail under ``ta``. Any other unit-stride load reports it once the reads of its last EG (old
value and v0) have returned, which for a trapping load includes its cut EGs. ``done`` follows the
write of the last EG. An element load reports both when it has finished. A store reports both once it
has read its last data EG. Reports are picked oldest first, one of each kind per cycle.

On a kill, younger entries leave the table in the same cycle. A burst of a killed load that is still
outstanding keeps its ID and its slot until the last beat arrives, so the ID is never reused while a
response for it can still come. The element engine stops at once for a killed access and drops the
responses of its reads in flight before it lets go of the channels (see Element accesses). The AR
channel completes a handshake that is already offered. An entry whose instruction has responded ignores
kills from then on. This matters because a store or a finished load can stay in the table, behind an
older store's B response, after the window has handed its tag to a new instruction.
