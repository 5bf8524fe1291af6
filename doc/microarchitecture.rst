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
  Its response is in ``ltrap``, ``lcause`` and ``ldata``.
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
registers are at hand and no trap waits at the commit point, so ``ren_valid`` is never high in a kill
cycle and the uop enters the window at the end of that cycle with the tag ``ren_tag``. The rest of the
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
     - That entry responds in this cycle, with a trap when ``cmt_kill`` is set
   * - ``ret_valid``, ``ret_release``, ``ret_nreg``, ``ret_pvd_old``, ``ret_vxsat``
     - seq to shadow
     - The oldest entry retires in this cycle, with the registers it supersedes
   * - ``seq_unresp``, ``seq_busy``
     - seq to shadow
     - Some entry has not responded, or has not retired

While the commit point holds a known trap, ``scp_seq`` withdraws ``disp_valid`` without a handshake,
since every younger instruction is about to be killed, and ``scp_shadow`` renames nothing.

The lowest eight free registers are preselected into a register together with their count, so
allocation only compares ``nreg_vd`` with the count. A group of n registers takes the n lowest free
registers in ascending order. A register released or restored in one cycle can
be allocated from the second cycle after it. A status report is recorded in the window at the end of its
cycle and the response is offered from the next cycle. A non-trappable instruction without a result is
offered from the cycle after its rename, so an instruction never commits in its own rename cycle. When a
commit and a rename name one architectural register in the same cycle, the committed map takes the
committing instruction's register and the speculative map the renamed one's. In a kill cycle the
speculative map is reloaded from the committed map including that cycle's commit of T. One entry
retires per cycle.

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
  being killed in that cycle is never granted. Every write is a whole EG, so units merge masked-off,
  tail and prestart elements themselves.
Write bus
  For each bank, ``wbus`` shows the write granted in the current cycle. Operand queues that wait for an
  EG capture it from the write bus in that cycle, matched on preg and EG.

Requests and write buffers are driven from registers, so that ``rgnt`` and ``wgnt`` are the only
combinational paths from the register file back into a unit.

Unit reports and kill
---------------------

Each unit drives one ``unit_rpt_t`` per cycle with three independent events:

``rdone``
  The instruction has made its last register-file read. Every dispatched instruction reports it once,
  even one that reads nothing.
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
drops every younger instruction from every stage, queue and buffer, and the window ignores reports
carrying younger tags. The instruction with the kill tag itself carries on.

Commit, release and rollback
----------------------------

The oldest entry that has not responded commits when its response is known: at once for a
non-trappable instruction without a result, at its ``st`` report otherwise. Commit sends a ``cmt_t`` to
the response queue in ``scp_issue`` and moves the entry's new registers into the committed map.

An entry retires in program order once it has committed, reported ``rdone`` and reported ``done``.
Retirement returns its ``pvd_old`` registers (for a writer) to the pool and merges its vxsat into the
CSR (``vxsat_set``). Because retirement is in order, a superseded register is released only after its
own writer, every reader older than its superseder, and the superseder itself are finished.

A trap at the head entry T commits T (as partly written), sends the trap response and, in the same
cycle, raises ``kill`` with T's tag and ``rollback`` towards ``scp_issue``: the speculative map is
reloaded from the committed map, the registers allocated by killed entries return to the pool as one
bitmap OR, the window tail moves back to T + 1, and ``scp_issue`` flushes its queue and decode stage and
restores T's vtype and vl with vstart at the offending element (unchanged for an illegal instruction).

Window status towards decode
----------------------------

``win_unresp`` is set while any instruction in ``scp_shadow`` or ``scp_seq`` has not responded;
``win_busy`` while any has not retired; ``cmt_tag`` is the tag of the oldest instruction that has not
responded (the next tag to be given when there is none). A CSR write waits in decode until
``win_unresp`` is clear, an access to vxsat or vcsr until ``win_busy`` is clear. A store sends nothing on
AXI until ``cmt_tag`` is not older than its own tag.

Testbench probes
----------------

The top-level tests observe two internal nets of ``scp_vpu`` to measure timing, and nothing else:
``vrf_wbus`` (``vrf_wr_t [NBANK]``, the write bus of each bank) and ``seq_kill`` (``kill_t``).

Load-store unit
---------------

``scp_lsu`` keeps up to eight dispatched loads and stores in an instruction table in program order.
Five pointers walk the table: the address check, the read-address generator, the old-value fetch, the
load drain and the store path. Each pointer passes over entries of the other kind, so loads and stores
proceed independently of each other except where their byte ranges meet. Unit-stride, mask,
whole-register and fault-only-first accesses move whole 32-byte beats through these pipelines.
Strided, indexed and segment accesses (element accesses) are run one element per cycle by the element
engine ``scp_lsu_elem``. An entry leaves the table from its head once a load has written its last EG,
or once a store has sent its last beat and received its last B response, and once both its reports
have been sent.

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
  value and v0 through ``scp_mask_elem`` and writes it from a four-entry write buffer. The old value of
  an EG is read only when one of its elements keeps its old value (prestart, masked off under ``mu``,
  tail under ``tu``, or cut by a trap).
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
computes it in three registered steps (two 11 x 32 multiplies, the four adds, then the region compare),
so the ``st`` report of such an access leaves 5 cycles after dispatch when the checker is free. The
check clears the access only when this range lies inside one permitting region, does not wrap, and
base and stride are both multiples of the element size. Every other element access, and every indexed access,
is checked element by element by the engine and reports its ``st`` from there.

The engine runs an element access only at the head of the table, from a copy of the entry taken one
cycle before it starts, once the unit-stride paths it shares have drained: the reorder buffer, the drain and the old-value queue for a load, the store path for a
store. While it runs it owns the AXI read channels and ``rreq[0]`` and the write port (loads), or the
AXI write channels (stores), and ``rreq[2]`` and ``rreq[3]`` in both cases. The pointers of the load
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
(the index zero-extended from its EEW). It wraps modulo 2^32, and the wrapped address is checked like
any other. A descriptor queue of four entries separates the element walk, which requests the index and
data EGs, from the address stage, which waits for them. Each read in flight takes the next of 16 ARIDs in
turn, and its data is parked under its ID, so responses can return in any order and are taken into the
EG in issue order. The engine holds at most 16 reads and 8 writes outstanding.

Reports
~~~~~~~

``rdone`` and ``done`` are separate events. A load reports ``rdone`` in the cycle after its address
check when it reads no old value and no v0: it is unmasked, has vstart 0, does not trap, and has no
tail or a tail under ``ta``. Any other unit-stride load reports it once the reads of its last EG (old
value and v0) have returned, which for a trapping load includes its cut EGs. ``done`` follows the
write of the last EG. An element load reports both when it has finished. A store reports both once it
has read its last data EG. Reports are picked oldest first, one of each kind per cycle.

On a kill, younger entries leave the table in the same cycle. A burst of a killed load that is still
outstanding keeps its slot, which is freed when the last beat arrives, so the ID is never reused while a
response for it can still come. The element engine stops at once for a killed access and takes the
responses of its reads in flight before it lets go of the channels. The AR channel completes a
handshake that is already offered. An entry whose instruction has responded ignores kills from then on.
This matters because a store or a finished load can stay in the table, behind an older store's B
response, after the window has handed its tag to a new instruction.
