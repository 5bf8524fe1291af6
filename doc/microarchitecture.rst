Scarp-VPU microarchitecture
===========================

Scarp-VPU runs on one clock with one synchronous active-low reset. Instructions arrive over the issue
port, are decoded in order by ``scp_issue``, renamed by ``scp_shadow``, placed in the instruction window
of ``scp_seq`` and dispatched to a functional unit. Units work by element group (EG, 256 bits, a quarter
of a register), read and write the register file ``scp_vrf`` through per-unit ports, and report back to
the window. Responses leave in program order from the window through ``scp_issue``.

.. code-block:: text

   issue --> scp_issue --> scp_shadow --> scp_seq ---> scp_alu  scp_mac  scp_rq  scp_perm  scp_mask  scp_lsu
   resp  <--  (queue,       (maps, pool,   (window,        |        read and write requests        |
              decode,        commit,        scoreboard,    v                                       v
              CSRs)          rollback)      dispatch)     scp_vrf (4 banks, 2R1W each)       AXI4 master

Shared types, opcodes and sizes are in ``rtl/scp_pkg.sv``. The rest of this document defines the
interfaces between the units. The ports and registers seen by software and by the system are specified
in ``interface.rst``.

Tags and age
------------

Every instruction that leaves decode, including CSR accesses, ``vset{i}vl{i}`` and illegal
instructions, takes the next window tag (``tag_t``, 6 bits). Tags are given in program order, starting at
0 after reset. After a trap of the instruction tagged T, the next instruction takes tag T + 1. At most 16
instructions are in the window, so ``tag_older(a, b)`` compares any two live tags by the sign of their
difference. Every arbiter in the block resolves a conflict in favour of the older tag, and between
requests of one tag in favour of the lower port index.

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
  two trap enables, all as they stood for this instruction in program order.
* ``scalar`` holds x[rs1], the sign- or zero-extended immediate, or x[rs3] for ``scp.vrq``, when
  ``src1_scalar`` is set. ``opb`` holds x[rs2].
* Register groups: ``vd``, ``vs1``, ``vs2`` with ``nreg_*`` (registers in the group, 1 to 8, fractional
  LMUL counting as 1), ``eew_*`` and ``*_mask`` (mask-register layout). ``rd_vs1``, ``rd_vs2`` say which
  sources are read, ``rd_vs3`` that the vd group is read as a source (store data, accumulator), and
  ``wr_vd`` that the vd group is written and so renamed. ``rd_vd`` asks for the old destination values
  as well (merges under tu/mu/prestart, accumulators).
* ``trappable`` (the instruction may still fault, so its response waits for the unit's status),
  ``result`` (its response carries a scalar from the unit), ``hold_vl`` (fault-only-first: decode waits
  for its response before the next instruction).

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

Register file
-------------

Physical register p, EG k is held in bank (p + k) mod 4 at address p. Each bank has two read ports and
one write port. The register file has ``NRP`` (4) read request ports and one write request port per
unit, numbered by ``unit_e``; ports of units that are not built are tied off at the top level.

Read
  A unit drives ``vrf_rreq_t`` {valid, preg, eg, tag} from a register. The request is granted
  (``rgnt``) in the same cycle when its EG is ready and it is among the two oldest requests for its
  bank. The data arrives on ``rdata`` with ``rvalid`` in the next cycle. A request that is not granted
  may change or be withdrawn.
Write
  A unit drives ``vrf_wr_t`` {valid, preg, eg, tag, data} from the head of its write buffer. The oldest
  request for a bank is granted (``wgnt``) and written at the end of the cycle. A request whose tag is
  killed by ``seq_kill`` in that cycle is never granted. A write of a killed instruction can still be
  granted in the trap-response cycle, before ``seq_kill`` is valid. Every write is a whole EG, so units
  merge masked-off, tail and prestart elements themselves.
Write bus
  For each bank, ``wbus`` shows the write granted in the current cycle. Operand queues that wait for an
  EG capture it from the write bus in that cycle, matched on preg and EG.

Requests and write buffers are driven from registers, so that ``rgnt`` and ``wgnt`` are the only
combinational paths from the register file back into a unit.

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

The trap response reaches ``o_resp_valid`` from the response queue in K + 1 at the earliest, and issue
is held from K until the cycle after the response is taken, so the handler bound (first handler
instruction accepted within 8 cycles of the trap response) is unchanged. Two assertions cover the
sequence: no rename in K or K + 1, and every write on the write bus belongs to a window entry that
holds its register.

Commit, release and rollback
----------------------------

The oldest entry that has not responded commits when its response is known: at once for a
non-trappable instruction without a result, at its ``st`` report otherwise. Commit sends a ``cmt_t`` to
the response queue in ``scp_issue`` and moves the entry's new registers into the committed map. An entry
that goes to no unit and cannot trap commits without a ``cmt_t``, since ``scp_issue`` has answered it.

A superseded register returns to the pool when three conditions hold:

#. its superseder W has committed,
#. the reads-done pointer has passed W, so every instruction up to and including W has reported
   ``rdone``, and
#. the register's own writer has set all four of its ready bits.

Only instructions up to W can read a register that W supersedes, so the in-order pointer is all the
read tracking needed. The writer condition covers a writer that committed early (a load after its
address check, a divide) and is still writing when W commits. The pointer moves one entry per cycle over
entries that reported ``rdone`` in an earlier cycle. Entries that go to no unit are read-done when they
enter the window. W's registers are released in the cycle the pointer passes W if W has committed, or
in the cycle W commits if the pointer has already passed it or passes it then (``cand_rdone``). A
released register whose writer has not finished waits in a 48-bit pending bitmap in ``scp_shadow``. It
enters the pool at the end of the first cycle that starts with its four ready bits set, and can be
allocated from the second cycle after that.

An entry retires in program order once it has committed, reported ``done`` and been passed by the
pointer, which means its registers have already been released. Retirement merges its vxsat into the
CSR (``vxsat_set``) and frees the window entry. It no longer holds back release, so a load at the window
head does not keep younger superseded registers out of the pool.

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

Testbench probes
----------------

The top-level tests observe two internal nets of ``scp_vpu`` to measure timing, and nothing else:
``vrf_wbus`` (``vrf_wr_t [NBANK]``, the write bus of each bank) and ``seq_kill`` (``kill_t``), which is
valid one cycle after the window sends the trap response to ``scp_issue``.

Load-store unit
---------------

``scp_lsu`` keeps up to eight dispatched loads and stores in an instruction table in program order.
Five pointers walk the table: the address check, the read-address generator, the old-value fetch, the
load drain and the store path. Each pointer passes over entries of the other kind, so loads and stores
proceed independently of each other except where their byte ranges meet. An entry leaves the table
from its head once a load has written its last EG, or once a store has sent its last beat and received
its last B response.

Address check
  At dispatch the unit computes the byte range of the body elements (vstart to evl). In the next cycle
  ``scp_lsu_check`` compares the whole range against the eight regions and tests the base for
  alignment. If the range lies inside one region that permits the access and the base is aligned, the
  instruction is clear, and the ``st`` report leaves at most 3 cycles after dispatch. Otherwise the
  checker steps from vstart one granule per cycle. A step covers the elements up to the end of the
  current 32-byte granule and never crosses a 256-element group of v0, so it holds at most 32 elements.
  The checker stops at the first active element that is misaligned or lies in a granule that no
  region permits. For a masked access it reads the v0 EG it needs through the
  load mask port, and only once that EG is written, because v0 may come from a load that is still
  draining through the same queue. A fault shortens the access to the beats below the one that holds the
  faulting element.
Reads
  ``scp_lsu_rob`` cuts the range of a checked load into INCR bursts at 256-byte boundaries, so no burst
  is longer than eight beats or crosses 4 KB, and gives each burst a free slot of the 128-entry reorder
  buffer. The slot number is the ARID, and beat b of the burst is stored in row (slot, address bits
  [7:5]). R data is always accepted. A queue of slot numbers in program order lets the drain read the
  rows in order, one beat per cycle, and frees each slot after its last row is read.
Drain
  ``scp_lsu_drain`` walks the beat positions of a load and forms each destination EG from two
  consecutive beats rotated by the base address bits [4:0]. It merges the EG with the old destination
  value and v0 through ``scp_mask_elem`` and writes it from a four-entry write buffer. Old values are read
  only for EGs that are not entirely new.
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
     - store data EGs
   * - ``rreq[3]``
     - v0 of stores

A load sends no AR until every older store whose byte range overlaps it has received its last B
response, and a store sends nothing until every older overlapping load has written its destination. Ranges
that wrap past the top of the address space are treated as overlapping everything. Reports of
``rdone`` and ``done`` are given together, after the last EG write of a load or the last data read of a
store.

On a kill, younger entries leave the table in the same cycle. A burst of a killed load that is still
outstanding keeps its slot, which is freed when the last beat arrives, so the ID is never reused while a
response for it can still come. The AR channel completes a handshake that is already offered. An entry
whose instruction has responded ignores kills from then on. This matters because a store or a finished
load can stay in the table, behind an older store's B response, after the window has handed its tag to
a new instruction.
