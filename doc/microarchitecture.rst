Scarp-VPU microarchitecture
===========================

Scarp-VPU runs on one clock with one synchronous active-low reset. Instructions arrive over the issue
port, are decoded in order by ``scp_issue``, renamed by ``scp_shadow``, placed in the instruction window
of ``scp_seq`` and dispatched to a functional unit. Units work by element group (EG, 256 bits, a quarter
of a register), read and write the register file ``scp_vrf`` through ports of their own, and report back
to the window. Responses leave in program order through the response queue of ``scp_issue``, which takes
them from the window or, for instructions finished at decode, from its own local queue.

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

Shared types, opcodes and sizes are in ``scp_pkg``, and functions used by several units (scalar
replication at SEW, element flags spread over bytes, elements per EG, the vxrm rounding increment) in
``scp_unit_pkg``. ``scp_issue_pkg``, ``scp_alu_pkg``, ``scp_mac_pkg``, ``scp_rq_pkg``, ``scp_perm_pkg``
and ``scp_lsu_pkg`` hold the types, sizes and port numbers of one unit each. The ports and registers
seen by software and by the system are specified in the interface specification.

.. table:: Sizes in ``scp_pkg``

   ===================================== ========== ==================================================
   Parameter                             Value      Meaning
   ===================================== ========== ==================================================
   ``NARCH``, ``NSLOT``, ``NPHYS``       32, 16, 48 Architectural, shadow and physical registers
   ``EG_PER_REG``                        4          EGs per register
   ``NBANK``, ``NVRF_RD``                4, 2       Register-file banks, and read ports per bank
   ``NUNIT``, ``NRP``                    6, 4       Functional units, and register-file read ports per
                                                    unit
   ``WIN``, ``IQ_DEPTH``                 16, 4      Window and issue-queue entries
   ``MAX_GRP``                           8          Registers in the largest group
   ``TAG_W``, ``PREG_W``, ``VL_W``       6, 6, 11   Widths of a tag, a physical register and a vl
   ``AXI_MAX_RD``, ``AXI_MAX_WR``        16, 8      Reads and writes outstanding
   ``AXI_MAX_BEATS``                     8          Beats per burst
   ``NREGION``                           8          Address regions
   ===================================== ========== ==================================================

Module hierarchy
----------------

Every module is in a file of its own under ``rtl/``, and the RAM wrapper ``scp_ram_1r1w`` with the
simulation models of its macros under ``rtl/ram/``. Instance counts are given in parentheses. Several
units are split only so that each part can be laid out alone. A module that differs from another only
in a parameter, such as ``scp_seq_disp_alu``, exists because a layout macro is named after its module.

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

Every instruction that enters the window takes the next window tag (``tag_t``). Instructions answered
from decode (``vset{i}vl{i}``, CSR accesses, instructions that update no element and illegal
instructions) take none. Tags are given in program order from 0 after reset, and after a trap of the
instruction tagged T the next instruction takes tag T + 1. The trap of an illegal instruction leaves the
next tag unchanged. At most 16 instructions are in the window, so ``tag_older(a, b)`` compares two live
tags by the sign of their difference. The register-file arbiters favour the older tag, and between
requests of one tag the lower port index. Inside the ALU, the reads of a ``vmv.x.s`` and chained work,
and the issue of chained work, go ahead of older work (Integer ALU).

Decode
------

Decode works on a copy of the issue-queue head held in a register beside the queue, together with the
head's encoding class (``insn_class_t``). Both are loaded when an entry becomes the head, from the next
entry or straight from the issue port, and the class is taken under the SEW set by a ``vset{i}vl{i}``
leaving decode in that cycle, so the legality checks start from flops. An instruction accepted into an
empty queue is decoded in the next cycle. A CSR write, the vtype and vl of ``vset{i}vl{i}`` and every
vstart update except the clear by a vector instruction are decided without the vector legality checks,
whose verdict is applied last.

.. table::

   ===================== ====================================================================
   Module                Contents
   ===================== ====================================================================
   ``scp_issue_cls``     Encoding class of OP-V and custom-2 words (``scp_issue_opv``) and of
                         loads and stores (``scp_issue_mem``)
   ``scp_issue_dec``     vtype, vl and vstart applied to the class, the uop and the legality
                         verdict
   ``scp_issue_vset``    vtype and vl of ``vset{i}vl{i}``
   ``scp_issue_csr``     The CSRs
   ``scp_issue_ptr``     Pointers of the issue, local and response queues (four entries each)
   ===================== ====================================================================

``scp_issue`` hands a ``uop_t`` to ``scp_shadow`` with a valid/ready handshake (``dec``). Everything the
units need is resolved at decode.

.. table:: Fields of ``uop_t``

   ================================== ==========================================================
   Field                              Meaning
   ================================== ==========================================================
   ``unit``, ``op``                   Functional unit (``unit_e``) and its opcode. ``UNIT_NONE``
                                      marks an instruction finished at decode, which
                                      ``scp_issue`` answers itself and never hands on.
   ``ltrap``, ``lcause``, ``ldata``   Response of a ``UNIT_NONE`` instruction
   ``vtype``, ``vl``, ``vstart``      State in force for this instruction in program order,
                                      with ``vxrm``, ``rqsat_en``, ``dotovf_en`` and ``vm``
   ``evl``                            Elements the unit processes. It differs from ``vl`` for
                                      whole-register moves and accesses, ``vlm.v`` and ``vsm.v``.
   ``src1_scalar``, ``scalar``        x[rs1], the extended immediate, or x[rs3] for ``scp.vrq``
   ``opb``                            x[rs2]
   ``vd``, ``vs1``, ``vs2``           Register groups, with their sizes in ``nreg_*`` (1 to 8,
                                      fractional LMUL counting as 1)
   ``eew_*``, ``*_mask``              Element width and mask-register layout of each group
   ``rd_vs1``, ``rd_vs2``             The source is read
   ``rd_vs3``                         The vd group is read as a source (store data, accumulator)
   ``rd_vd``                          The old destination is read (merges under tu, mu or
                                      prestart, accumulators)
   ``wr_vd``                          The vd group is written and so renamed
   ``lsu_mode``, ``nf``               Access mode, and segment fields or whole registers less one
   ``trappable``                      The response waits for the unit's status
   ``result``                         The response carries a scalar from the unit
   ``hold_vl``                        Fault-only-first load. Decode waits for its response.
   ================================== ==========================================================

Rename and the window link
--------------------------

``scp_shadow`` renames the uop into ``ruop_t``, adding ``pvd`` (fresh registers of the written group),
``pvd_old`` (current mapping of the vd group: superseded registers, store data or accumulator),
``pvs1``, ``pvs2``, ``pvs3`` (the group after vs1, the shift group of ``scp.vrq``) and ``pv0``. Entries
past ``nreg_*`` are don't-care.

Allocation is all-or-nothing. Up to eight free registers are preselected into a register with their
count, so allocation only compares ``nreg_vd`` with the count, and a group of n takes the first n. In a
cycle without an allocation the preselection is the eight lowest free registers, and in the cycle of an
allocation the next eight of the set the current ones came from, so the group size does not feed the
ranking logic. A register released or restored in one cycle can be allocated from the second cycle
after it, or later while renames follow each other without a gap.

Rename has no holding stage. ``scp_shadow`` raises ``ren_valid`` only in a cycle in which it accepts a
``dec`` uop, which needs window room (``ren_ready``), enough preselected registers, no trap waiting at
the commit point and no kill raised in the previous cycle. The uop enters the window at the end of that
cycle with tag ``ren_tag``. When a commit and a rename name one architectural register in one cycle, the
committed map takes the committing register and the speculative map the renamed one.

.. table:: Link between ``scp_shadow`` and its neighbours

   ======================================== ========= ============================================
   Signals                                  From      Meaning
   ======================================== ========= ============================================
   ``dec_valid``, ``dec_uop``               issue     Decoded uop (``dec_ready`` back)
   ``cmt``                                  shadow    Response of the committing entry (``cmt_t``),
                                                      held while ``cmt_ready`` is low
   ``rollback``                             shadow    Trap at the commit point, with the vtype, vl
                                                      and vstart to restore (``rollback_t``)
   ``win_unresp``                           shadow    Some instruction has not committed
   ``sat_busy``, ``sat_pending``            seq       Some entry other than a store or
                                                      ``vmv.x.s`` has not reported done, and the
                                                      OR of the saturation of done entries not
                                                      yet retired, both registered
   ``vxsat_clear``                          issue     A vxsat or vcsr write clears ``sat_pending``
   ``vxsat_set``                            shadow    A retiring instruction saturated
   ``ren_valid``, ``ren_uop``               shadow    Renamed uop (``ren_ready``, ``ren_tag`` back)
   ``cand_valid``, ``cand_uop``             seq       Oldest entry not responded (tag ``cmt_tag``)
                                                      and the status its unit reported
                                                      (``cand_st_*``)
   ``cmt_fire``, ``cmt_kill``               shadow    That entry commits in this cycle, with a trap
                                                      response when ``cmt_kill`` is set
   ``cand_rdone``                           seq       The reads-done pointer has passed the
                                                      candidate, or passes it in this cycle
   ``release`` (48 bits)                    seq       Superseded registers of the committed entry
                                                      that the pointer passes in this cycle
   ``reg_written`` (48 bits)                seq       All four ready bits of the register are set
   ``ret_valid``, ``ret_vxsat``             seq       The oldest entry retires, with its saturation
   ``seq_unresp``, ``seq_busy``             seq       Some entry has not responded, or not retired
   ======================================== ========= ============================================

A status report is recorded in the window at the end of its cycle and the response is offered from the
next cycle. A non-trappable instruction without a result is offered from the cycle after its rename, so
no instruction commits in its own rename cycle. One entry retires per cycle. While the commit point
holds a known trap, ``scp_seq`` withdraws ``disp_valid`` without a handshake and ``scp_shadow`` renames
nothing.

Window, scoreboard and dispatch
-------------------------------

``scp_seq`` holds 16 entries in program order. Each functional unit has its own dispatch port
(``disp_valid``, ``disp_ready``, ``disp_uop``). Instructions of one unit are dispatched in program
order, and units do not wait for each other. A killed instruction is never dispatched, including in the
kill cycle.

The scoreboard is one ready bit per physical EG (48 x 4), exported as ``eg_ready``. The bits of a
register are cleared when it is allocated, and each is set at the end of the cycle in which the write of
its EG is granted. Registers 0 to 31 are ready after reset. A register-file read is granted only for an
EG whose ready bit is set.

.. table::

   ========================== ===============================================================
   Module                     Contents
   ========================== ===============================================================
   ``scp_seq``                Reads-done pointer, release of superseded registers, the kill
                              register, and the window registers as named wires for the
                              proofs and testbenches
   ``scp_seq_entry`` (2)      Payload of eight entries each, written at rename
   ``scp_seq_window``         Entry status, the head, commit and tail pointers, the commit
                              candidate and retirement
   ``scp_seq_disp_<unit>``    Dispatch of one unit, oldest entry first, around one
                              ``scp_seq_disp`` with its ``UNIT`` parameter
   ``scp_seq_board``          The scoreboard and ``reg_written``
   ========================== ===============================================================

Register file
-------------

Physical register p, EG k is held in bank (p + k) mod 4 at address p. Each bank has two read ports and
one write port. Every unit has the same ports towards the register file and the window, and
``scp_lsu`` adds ``cmt_tag``, the regions, the bus-error report, ``o_idle`` and the AXI master.

.. table:: Ports of a functional unit

   =========== ==================================================================================
   Group       Ports
   =========== ==================================================================================
   Dispatch    ``i_disp_valid``, ``o_disp_ready``, ``i_disp_uop`` (``ruop_t``)
   Read        ``o_rreq[NRP]`` (``vrf_rreq_t``), ``i_rgnt``, ``i_rvalid``, ``i_rdata``
   Write       ``o_wreq`` (``vrf_wr_t``), ``i_wgnt``
   Capture     ``i_wbus[NBANK]``, the write bus of each bank
   Window      ``i_eg_ready`` (scoreboard), ``i_kill`` (``kill_t``), ``o_rpt`` (``unit_rpt_t``)
   =========== ==================================================================================

Read
  A request {valid, preg, eg, tag} is driven from a register and granted (``rgnt``) in the same cycle
  when its EG is ready and it is among the two oldest requests for its bank. The data arrives with
  ``rvalid`` in the next cycle. A request that is not granted may change or be withdrawn.
Write
  A request {valid, preg, eg, tag, data} is driven from the head of the unit's write buffer. The oldest
  request for a bank is granted (``wgnt``) and placed on the write bus. A request that is not granted
  stays valid with the same tag, register and EG in the next cycle unless it is killed (the ALU may put
  a chained EG ahead of it, as under Execute). A request killed by ``kill`` in
  that cycle is never granted, but a write of a killed instruction can still be granted in the
  trap-response cycle, before ``kill`` is valid. Every write is a whole EG, so units merge masked-off,
  tail and prestart elements themselves. The bank is written from a register at the end of the cycle
  after the grant, and a read granted in that cycle for the same bank and address takes the data from a
  bypass register.
Write bus
  ``wbus`` shows the write granted in each bank in the current cycle, with every field zero when there is
  none. Operand queues waiting for an EG capture it there in that cycle, matched on preg and EG. Every
  capture point (the ALU slots, the MAC and RQ operand queues) only registers what it captures and uses
  it from the next cycle. The bus is not registered inside the register file, because a narrowing ALU
  consumer would then miss the 3-cycle chaining target.

``rgnt`` and ``wgnt`` are the only combinational paths from the register file back into a unit. A
request payload need not be reset and is X at gate level while idle, so the bank of a request is decoded
and qualified with its valid before it reaches any select.

.. table:: Read ports of each unit

   ====== ============================ ============================== =============================
   Unit   ``rreq[0]``                  ``rreq[1]``                    ``rreq[2]``, ``rreq[3]``
   ====== ============================ ============================== =============================
   ALU    vs1                          vs2, and the source of         old destination while
                                       ``vmv.x.s`` ahead of all       ``rd_vd`` is set, v0 of
                                       else                           masked instructions
   MAC    c: old vd, or vs2 for        a: vs2, or old vd for          b: vs1 (not for ``.vx``),
          ``vmadd`` and ``vnmsub``     ``vmadd`` and ``vnmsub``       v0, and a, b or c of a later
                                                                      queue entry when v0 is idle
   RQ     accumulator (vs2)            multiplier (vs1)               shift (``pvs3``), v0 EG 0 and
                                                                      then the old destination
   PERM   vs2: reduction, gather and   vs1 EG 0 of a reduction,       old destination (and the
          compress sources, lower      upper EG of a slide pair,      second index EG of
          EG of a slide pair           gather indices, compress       ``vrgatherei16.vv`` at SEW 8),
                                       selector                       v0
   MASK   vs2                          vs1 of a logical instruction   old destination, v0
   LSU    old destination of loads     v0 of loads, and the address   store data and element-load
                                       check                          indices, v0 of stores and
                                                                      element accesses and
                                                                      element-store indices
   ====== ============================ ============================== =============================

.. table:: Modules of ``scp_vrf``

   ========================= ============================================================
   Module                    Contents
   ========================= ============================================================
   ``scp_vrf``               Read eligibility, the pairwise age orders (shared by the
                             banks), the grant and port of each read, registered for the
                             return, and the write bank decode and kill
   ``scp_vrf_bank`` (4)      Write winner and grants, the ``wbus`` slice, the write and
                             bypass registers, the read address selects and two RAM
                             copies (eight ``fakeregfile_64x64``)
   ``scp_vrf_return`` (6)    Read crossbar of one unit's four ports, selecting one of the
                             eight bank read ports by the bank and port registered at the
                             grant
   ========================= ============================================================

Unit reports and kill
---------------------

Each unit drives one ``unit_rpt_t`` per cycle with three independent events. Every dispatched
instruction reports ``rdone`` and ``done`` exactly once, even one that reads nothing.

``rdone``
  The instruction can make no further register-file read of any kind: sources, v0, indices, and
  old-destination EGs for tail, prestart, inactive and cut elements. A load may report it at dispatch
  only if it is unmasked, not indexed, not fault-only-first, has vstart 0 and no tail under tu. A
  trapping instruction reports it only after the reads for its cut EGs. The window frees registers on
  this report, so an early report lets a register be reused under a pending read.
``done``
  Every EG of the destination group has been written, once each. ``done_vxsat`` is set if any active
  element saturated.
``st``
  Status of an instruction marked ``trappable`` or ``result``. A clear status carries the scalar result
  in ``st_data`` and, for a fault-only-first load that trimmed vl, ``st_vl_valid`` and ``st_vl``. A trap
  carries ``st_cause``, ``st_elem`` (the first offending element) and ``st_data`` (tval). The unit then
  writes the remaining EGs, with old values from ``st_elem`` on, and reports ``done``.

``kill`` {valid, tag} kills every instruction younger than the tag. In the cycle it is valid every unit
drops those instructions from every stage, queue and buffer. It comes from a register, so it is valid
in the cycle after the window sends T's trap response to ``scp_issue`` (cycle K).

.. table::

   ======= ============================================== ==========================================
   Cycle   Window and maps                                Units and register file
   ======= ============================================== ==========================================
   K       T commits with its trap response. Younger      Units may still report, read, and have
           entries leave, the tail and the reads-done     writes of killed instructions granted,
           pointer move back to T + 1, the speculative    which land in registers that have just
           map is reloaded (including T's commit) and     returned to the pool.
           the killed registers return to the pool.
           Nothing is renamed or dispatched.
   K + 1   Reports of tags younger than T are ignored     ``kill`` is valid. Units drop the killed
           (as in K). Nothing is renamed.                 instructions and no write of theirs is
                                                          granted.
   K + 2   Renaming resumes. The earliest allocation of   No killed instruction is left.
           a returned register clears its ready bits
           after the last killed write has landed.
   ======= ============================================== ==========================================

The trap response reaches ``o_resp_valid`` in K + 1 at the earliest. Issue is held from K + 1 until the
cycle after the response is taken, and an instruction accepted in K is flushed with the issue queue.
Assertions check that nothing is renamed in K or K + 1 and that every write on the write bus belongs to a
window entry that holds its register.

Commit, release and rollback
----------------------------

The oldest entry that has not responded commits when its response is known: at once for a
non-trappable instruction without a result (including a dot product made non-trappable by its
accumulator bound), and at its ``st`` report otherwise. Commit sends a ``cmt_t`` {valid, trap, cause,
data, vl_valid, vl} to the four-entry response queue in ``scp_issue`` and moves the entry's new
registers into the committed map. ``cmt_ready`` is low while the response queue is full or a local
response is due first. ``scp_issue`` hands on no instruction that goes to no unit. The window still
accepts such an entry, which only the unit testbenches send, and commits it at once with its ``ltrap``
response.

A superseded register returns to the pool when three conditions hold:

#. its superseder W has committed,
#. the reads-done pointer has passed W, so every instruction up to and including W has reported
   ``rdone``, and
#. the register's own writer has set all four of its ready bits.

Only instructions up to W can read a register that W supersedes, so the in-order pointer is all the read
tracking needed. The writer condition covers a writer that committed early (a load after its address
check, a divide) and is still writing when W commits. The pointer passes at most one entry per cycle,
over entries that reported ``rdone`` in an earlier cycle. An entry that goes to no unit is read-done
when it enters the window.

A quiet load counts as read-done from the cycle after its clear ``st`` report, because it reads no
register after its address check. A quiet load writes vd, is unmasked, has vstart 0, and is a mask
load, a whole-register load, or a unit-stride load with no segment fields and vta set. Its entry still
retires only after the unit's own ``rdone``, one or two cycles later, so no report names a retired tag.

W's registers are released in the cycle the pointer passes W if W has committed, or in the cycle W
commits if the pointer has passed it or passes it then (``cand_rdone``). A released register whose
writer has not finished waits in a 48-bit pending bitmap in ``scp_shadow``. It enters the pool at the
end of the first cycle that starts with its four ready bits set.

An entry retires in program order once it has committed, reported ``rdone`` and ``done``, and been
passed by the pointer. Retirement merges its vxsat into the CSR (``vxsat_set``) and frees the window
entry. Release does not wait for retirement, so a load at the window head does not keep younger
superseded registers out of the pool.

A trap at the commit point T commits T as partly written, sends the trap response and raises
``rollback`` in the same cycle. The speculative map is reloaded from the committed map, the registers
allocated by killed entries return to the pool as one bitmap OR, and the window tail moves back to
T + 1. ``scp_issue`` flushes its issue queue, decode stage and local queue and restores T's vtype and
vl, with vstart at the offending element. Because tags after T
are given out again, a reads-done pointer past T + 1 moves back to T + 1. Left ahead, it would count a
resumed instruction as read-done and free its old destination under its prestart merge. T's destination
EGs are all written, so nothing of T is left in the pending bitmap.

A long reader holds the pointer. A divide at LMUL 8 reads its sources for about 1,000 cycles and keeps
every register superseded by a younger instruction out of the pool until it finishes. This delays
release but never deadlocks, because the reader only waits for older instructions.

Accumulator bounds
~~~~~~~~~~~~~~~~~~

A trappable dot product makes the scalar core wait for its response, which comes after its last EG. By
the bit-growth rule of *Implementasi FFT Integer FPGA*, section "Kedalaman sampel input sedikit", the
four products of one element add at most 4 x 255 x 255 = 260,100, less than 2^18, so most dot products
cannot overflow. ``scp_shadow`` keeps a 5-bit bound for every physical register, written when the
register is allocated. Bound b means that every element, read at SEW 32, lies within b x 2^18 of zero.
Bound 31 means nothing is known and is the reset value.

.. table:: Bound given to each register of a renamed group

   =========== =========================================================================
   Bound       Writer
   =========== =========================================================================
   1           ``vmv.v.x`` or ``vmv.v.i`` (``ALU_MERGE`` with vm set and a scalar source) at
               SEW 32, with vstart 0, vta set and a scalar from -2^18 to 2^18
   b + 1       ``scp.vqdot*`` whose superseded registers all have bounds of 29 or less, b
               being the bound of the register it supersedes
   31          Every other writer
   =========== =========================================================================

The splat needs vta and vstart 0 because undisturbed tail and prestart elements keep old values, and
SEW 32 because a splat of 0x7fff at SEW 16 reads as 0x7fff7fff. A dot product keeps every element it
does not update or sets it to -1, so the old bound plus one covers its whole group. A dot product whose
superseded registers all have bounds of 29 or less ends within 30 x 2^18 of zero and cannot overflow, so
``scp_shadow`` renames it with ``trappable`` clear even when ``dotovf_en`` is set, and ``scp_mac`` runs
it without the overflow check (assertion ``a_bounded_dot``).

The rename decision reads flags, not bounds. Each architectural register has a speculative flag, set
while its mapped register has a bound of 29 or less, and a committed flag. A rename sets the flags of its
destination group, a commit copies the committing registers' bounds into the committed flags, and a
rollback reloads the speculative flags from the committed ones. A bound changes only at allocation,
when its register is in neither map. Assertions ``a_spec_safe`` and ``a_cmt_safe`` check each flag
against its register's bound.

Invariants
~~~~~~~~~~

Each invariant is an assertion:

* No group becomes architectural while an older instruction may still trap: commit only at the oldest
  unresponded entry (``scp_seq``).
* No chained consumer reads an EG before it is written: no read is granted before its EG is ready
  (``scp_vrf``).
* Every shadow slot has one owner and is freed once: every register is free, committed, speculative,
  superseded and unreleased, or pending, exactly once, and is released once (``scp_shadow``).

A bounded dot product cannot trap, and the bound rule changes only ``trappable``, the bound table and the
flags, so it leaves all three intact. At idle the pool, the committed map and the pending bitmap hold
all 48 registers exactly once, and the pending bitmap is empty one cycle later.

Window status towards decode
----------------------------

``cmt_tag`` is the tag of the oldest instruction that has not committed, or the next tag to be given
when there is none. A store sends nothing on AXI until ``cmt_tag`` is not older than its own tag.

An instruction that goes to no unit (``vset{i}vl{i}``, a CSR access, an instruction that updates no
element, an illegal instruction) is answered by ``scp_issue`` itself. At decode its response enters the
four-entry local queue with the number of older instructions that still owe a response from the window,
counting one in the decode register. Every response from the window lowers each local count, and the
head entry goes to the response queue, ahead of the window, once its count is zero. Such an instruction
never enters the decode register, so it takes no tag and no window entry and is decoded while the
decode register waits for room in the window. Tags therefore number only the instructions that enter the
window, in program order. Decode stalls while the local queue is full. A rollback flushes it, since every
entry waiting then is younger than the trap, and the restored vtype and vl undo a younger
``vset{i}vl{i}`` that decode has already applied.

An illegal instruction enters the local queue with its trap response (cause 2, tval the instruction
word). In the cycle it is decoded the issue queue is flushed, and issue stays blocked until the cycle
after its trap response is taken, as after a rollback. Nothing younger is decoded, so the illegal
instruction needs no kill and no rollback, and vtype, vl and vstart keep their values. The flush is
safe before the older instructions have answered, because whichever trap comes first discards every
instruction younger than the illegal one. An older trap flushes the local queue and the illegal
instruction with it.

A CSR write other than ``vset{i}vl{i}`` waits in decode until the decode register and the local queue
are empty and ``win_unresp`` is clear. An access to vxsat or vcsr also waits until ``sat_busy`` is
clear, so every older instruction other than a store or ``vmv.x.s`` has reported done, though not
every one has retired. Every unit but the LSU reports done in the cycle after the last EG or scalar result of the
instruction leaves its write buffer, and the LSU reports a load once its last write has left the load
write buffer, so the access follows the last register-file access of the older instructions closely. A
store reports done only when it has finished sending its data, which can be long after its last source
read when AW, W or the limit of eight outstanding writes holds it back. A ``vmv.x.s`` has answered
once its source is read, but reports done only after it has issued in the ALU in age order. Both are
therefore marked at rename and left out of ``sat_busy``. They cannot change vxsat, and every
instruction took its vxrm at decode, so nothing that the access reads or writes depends on them. The
assertion ``a_vxsat_never_sat`` of the window checks that neither reports a saturation. A read returns the CSR ORed with
``sat_pending``, and a write clears the saturation flags of the window entries as well as the CSR, and
overrides a saturation merged from an entry that retires in the same cycle. Both flags lag the window by
one cycle, which is safe because an entry renamed in that cycle has not yet responded and the access is
still held by ``win_unresp``.

Regions, bus errors and idle
----------------------------

``scp_issue`` drives the eight regions to ``scp_lsu`` as ``region_t`` {base, limit, r, w} straight from
its CSRs, base and limit in 32-byte granules. A region write takes effect at the end of its decode cycle,
when every older load and store has responded.

``scp_lsu`` reports a bus error as a registered ``buserr_t`` {valid, write, resp, addr}, valid for one
cycle, and reports only the read error when a read and a write error arrive in one cycle. ``scp_issue``
captures the report into ``scpbuserr`` and ``scpbusaddr`` while ERR is clear and drives
``o_irq_buserr`` from ERR.

``o_idle`` is high when the issue queue, decode register, local queue and response queue are empty,
``win_busy`` is clear and ``scp_lsu`` is idle. The top-level tests observe these internal nets of
``scp_vpu`` to measure timing, and nothing else: ``vrf_wbus`` (``vrf_wr_t [NBANK]``), ``seq_kill``
(``kill_t``), the read requests and grants of the load-store unit (``vrf_rreq`` and ``vrf_rgnt`` at
``UNIT_LSU``), whose granted reads are the source reads of stores, and the decode of ``scp_issue``
(``dec_load`` and ``local_resp``), from which the testbench gives each instruction that enters the
window its tag.

Functional units
----------------

.. table:: Unit resources

   ====== ============ ================== ================== ========================================
   Unit   Instructions Operand queue      Write buffer       Rate
   ====== ============ ================== ================== ========================================
   ALU    4 slots      2 entries per slot 2 entries          1 EG per cycle over all slots, divide 1
                                                             EG per SEW + 2 cycles
   MAC    4            4 entries          3 entries          1 EG per cycle at SEW 8 and for dot
                                                             products, per 2 cycles at SEW 16, per 4
                                                             at SEW 32
   RQ     2 slots      3 entries          2 entries          1 input EG per cycle, 1 output EG per 4
   PERM   1            4 steps            2 entries          1 step per cycle
   MASK   1            4 steps            2 entries          1 step per cycle
   LSU    16           4 entries per port 4 entries, then a  1 beat per cycle unit-stride, 1 element
                                          skid register      per cycle otherwise
   ====== ============ ================== ================== ========================================

Integer ALU
~~~~~~~~~~~

``scp_alu`` holds up to four instructions in slots (``scp_alu_slot``) and issues one EG per cycle from
any of them into its pipe (``scp_alu_pipe``), which writes through ``scp_alu_wbuf``. Each slot fetches
its steps in order into its operand queue, one entry per step with four operands. A step is one
destination EG, except that a narrowing instruction takes two steps per destination EG (one per source
EG) and a mask-producing instruction one step per source EG. The v0 operand of a step keeps only the
32-bit window of v0 that holds the step's mask bits. A mask producer merges each step's chunk of mask
bits with the old value and accumulates it, writes the mask EG with its tail set at the step that
completes it, reads the old mask EG at every body step, and writes the mask EGs past the last body step
as all ones without reading them.

Operands
  A source or v0 operand that is not yet written waits in its entry and is captured off the write bus.
  Each port of a slot has one capture path, which serves the head entry, then the other entry, then the
  step being fetched. An operand written while the path serves another entry is read from its bank in
  the next cycle instead. The old destination operand is never captured. It waits for its write and is
  then read. An entry is chained when it captured or waits for a source or v0 operand, or when the last
  EG of its vs1 or vs2 group is not yet written, and a chained entry gets its reads ahead of older
  requests. Each read request leaves from a register. Each slot works out its next requests for a
  pop of its head and for none, and its pop bit from issue select, which settles before the captures
  off the write bus, picks one of them ahead of the arbitration. The arbitration runs for the port's
  registered request granted and for it not granted, so that the grant passes through one multiplexer
  into the request register.
Select
  A head entry is complete when each operand is held, was granted a read in the cycle before, or waits
  for the EG at the head of the unit's own write buffer. An operand captured off the write bus counts
  from the next cycle. A chained head at its first EG (step 0, or steps 0 and 1 of a narrowing
  instruction) goes first, then a chained head past its first EG, then the oldest, each rank by age. A
  chained head keeps its rank after its capture cycle, and the chaining target is measured at that first
  EG. The ranks come from registered slot fields (step, age), so that they add no logic between the
  ready bits and the pop. A ``vmv.x.s`` is issued only after its result has been reported (Reports), and
  then only to pass through the write buffer for its ``done``. The chosen step, its lane controls and
  its operands (scalars replicated, widened halves extended) are registered in the execute register. The
  step goes on only if its slot is not killed and, when it waits for the unit's own write, that write is
  granted in the same cycle. The kill and the write grant reach only valid and pop bits, never the
  operand multiplexers.
Execute
  The execute stage computes the EG, merges it with the old value through ``scp_mask_elem`` and pushes
  it into the write buffer. While the buffer is full the stage holds its step and select chooses
  nothing. The buffer writes in order, except that a chained EG that requests a write goes ahead of an
  unchained EG of another slot, so an older EG that lost its bank cannot cost the chain a second write.
  A chained last EG moves ahead only once its read-done report has been sent, and an entry that writes
  nothing (``vmv.x.s``) never moves ahead, so the waiting request is never withdrawn.
  The valid of the write request leaves from a register of its own, loaded with the valid, write flag
  and read-done wait of the next head entry. The pop and the own-write captures of the slots decode the
  same condition from the head entry, so that their load stays off the port.
Chaining
  An ALU producer writes EG0 in c0. A consumer waiting for it is selected in c0 with the EG taken from
  the write-buffer head, executes in c1 and is written in c2. A narrowing consumer needs EG1 and is
  written in c3. An EG from another unit is captured at the end of c0, so the consumer is written in c3.
Datapath
  Four 64-bit lanes, each with a segmented shifter, a split adder and result logic, cut at the element
  boundaries of SEW, or of twice SEW for widening and narrowing steps. The adder is the SIMD-split adder
  of *Implementasi FFT Integer FPGA*, section "Penghancur": a gap bit below each byte passes the carry
  or injects the element's carry-in, and a carry-save stage in front adds the extra unit that averaging
  subtraction needs. Left shifts use the right shifter on the bit-reversed lane. The rounding bit of an
  averaging add comes from operand bits and that of a scaling shift or ``vnclip`` from the shifted-out
  bits, and it enters the adder as carry-in, so every operation but divide fits one stage.
Divider
  Divide and remainder EGs go through a restoring divider (``scp_alu_div``) beside the pipe, one EG per
  SEW + 2 cycles. It takes the oldest slot whose head is a divide step with body elements. The step stays
  at its slot's head until the result is ready and then passes through the execute stage, so the old
  value and v0 of the EG are read once. One adder makes the dividend positive and then runs the
  iterations, adding a negative divisor instead of subtracting it, and a second adder negates the result.
Reports
  ``rdone`` follows once a slot has fetched every step and every read it requested has been granted.
  Source operands still waiting for a capture come off the write bus, and their register cannot be
  released before it is written. An old destination operand that still waits counts as a read to come.
  The last EG leaves the write buffer only after ``rdone``, and ``done`` follows its write. A
  ``vmv.x.s`` reports its ``st`` straight from its slot, once its source EG is held there: element 0 of
  the registered head operand, sign-extended from SEW, the oldest such move first. Neither issue select
  nor a held execute stage can delay it, so the move answers 4 cycles after the write of its source EG
  when it takes the EG off the write bus, and 5 cycles after the grant of its read otherwise.

The execute register is split between ``scp_alu_exec`` (the four lanes, with the lane controls, both
source operands and the v0 bits) and ``scp_alu_pipe`` (valid, step, slot, chained flag, a copy of the
slot's fields, the old value and the v0 window), loaded on the same ``i_load``. Each module is laid out
alone against the port delays, so the lanes must start at flops, and the pipe copies the slot's fields at
issue rather than selecting them from ``i_slot_info``. A slot is freed only when its last EG leaves the
write buffer, so the copy stays equal to the slot's fields (assertion ``a_info_held``).

Multiply unit
~~~~~~~~~~~~~

``scp_mac`` executes the integer multiplies, multiply-adds, ``vsmul`` and the three dot products on 32
signed 9 x 9 multipliers, eight per lane. It takes instructions in program order into a table and works
on one destination EG at a time. A fetch pointer walks the destination EGs of the oldest instruction not
yet fetched into the operand queue, which reads the operands or captures them from the write bus. The
queue head is issued once per pass into the multiply stage. The sum stage forms the result, merges it
with the old destination and places it in the write buffer, whose entries shift towards the head, so
the write request comes straight from a register.

Operands
  Each port reads for the oldest queue entry that still needs it. An operand is read only for EGs with a
  body element, except the old destination, read whenever ``rd_vd`` is set. A widening form reads a and
  b once per source EG. The odd destination EG of a pair is queued with ``reuse`` set and issues with the
  a and b that the even one left in a register, unless vstart leaves the even EG without a body element.
  A masked instruction reads each v0 EG once, for the first destination EG with a body element that it
  covers (one v0 EG covers 8 destination EGs at SEW 8 and 16 for a widening form). The later ones are
  queued with ``mask_reuse`` set and issue with the v0 EG that the first one left in a register.
Bank conflicts
  All three sources of a multiply-add, or of a masked multiply that reads its old destination, can fall
  into one bank with two read ports. c is placed on port 0, which wins within one tag. The v0 port
  (port 3) is idle in most cycles, so it reads for the oldest operand that its own port has passed
  over, and the data is taken from port 3 into that operand. A port that loses a bank tie, at the
  first EG or where a source moves to its next register, is caught up this way within a few cycles,
  while the two entries held back at issue (see Timing) hide the lag.
Timing
  With the reads granted in cycle c the data arrives in c+1 and is multiplied, the sum stage runs in c+2
  and the write request leaves the buffer in c+3. A pass issues only when the write buffer can hold every
  final pass in flight, so the pipe never stalls after issue. While its own instruction still has
  destination EGs to fetch, the head issues only from a full queue. An instruction that finds the unit
  empty therefore issues its first EG two cycles later, and every read then has two cycles to lose bank
  ties before the head needs it. A head whose instruction is fully fetched is never held, so the fetch
  of a younger instruction cannot split the writes of an older one. In a stream the queue is full when
  the fetch moves to the next instruction, and instructions follow each other without a gap.
Reports
  ``rdone`` follows once every EG is in the queue and no operand still waits for a read grant. ``done``
  follows the grant of the last EG write.

Every operand byte is widened to 9 bits, with its sign from the top byte of a signed element and zero
otherwise. Multiplier m sits under byte m of the EG. In pass p it multiplies byte m of a by byte p of
the b element that contains byte m, and a wide product is the sum of these partial products at their
byte weights, as in *Implementasi FFT Integer FPGA*, section "Implementasi pengganda lebar". The dot
products multiply byte m of a by byte m of b with no shift. A destination EG with no body element takes
one pass.

.. table:: Passes

   ============================= ===================== =================
   Instruction                   Passes per EG         Multipliers used
   ============================= ===================== =================
   SEW 8, and every dot product  1                     32
   SEW 16                        2                     32
   SEW 32                        4                     32
   Widening at SEW 8             1                     16
   Widening at SEW 16            2                     16
   ============================= ===================== =================

Every element is held at twice its destination width up to the final add, which covers the full
``vmulh`` product. The multiply stage places the 32 products in four rows and adds two more: the addend
and zero in the first pass, and in later passes the sum and carry rows left in the stage register, so
the running sum is kept in carry-save form. Three carry-save levels reduce the six rows to the stage
register. The sum stage adds the two rows in a split carry-propagate adder per 64 bits, with a gap bit
below every 16 bits, and picks the result bits. Carries into the lowest bit of an element are dropped
at every level.

.. table:: Addend and result bits

   ==================================================== ========================== ==================
   Instructions                                         Addend (first pass)        Result bits
   ==================================================== ========================== ==================
   ``vmul``, ``vwmul*``                                 none                       low half
   ``vmulh``, ``vmulhu``, ``vmulhsu``                   none                       high half
   ``vmacc``, ``vmadd``, ``vwmacc*``, ``scp.vqdot*``    c                          low half
   ``vnmsac``, ``vnmsub``                               inverted c                 low half, inverted
   ``vsmul``                                            2^(SEW-2) under rnu, rne   bits 2 x SEW - 2
                                                                                   to SEW - 1
   ==================================================== ========================== ==================

The subtracting forms use c - x = ~(~c + x). ``vsmul`` clears the result's lowest bit under rne when the
discarded bits are all zero and sets it under rod when they are not. Its two top sum bits differ only
for the most negative value squared, which saturates to the largest positive value and sets vxsat if
the element is active. ``scp_mac_mul`` holds the multipliers, the carry-save levels, the stage register
and the carry-propagate adder, and ``scp_mac_sum`` only the result pick, saturation and overflow flags,
so its result pick is the only path from port to port.

By the bit-growth rule of *Implementasi FFT Integer FPGA*, section "Kedalaman sampel input sedikit", a
product of two 9-bit values needs 17 bits, four of them 19, and the accumulator plus that sum at most
33, so a dot-product element overflows exactly when bits 32 and 31 of its 64-bit sum differ. With
``dotovf_en`` clear the low 32 bits are written. With it set, unless the accumulator bound rules out an
overflow, the sum stage checks active elements only. The first EG with an overflowing active element is
written with new values below that element and old values from it on, and the ``st`` report carries
cause 25, tval 0 and the element index. Every later EG is written with its old value. Without an
overflow the ``st`` report is clear. Either report leaves in the cycle after the sum stage of its EG.

Operand queues
~~~~~~~~~~~~~~

The operand queues of ``scp_mac`` and ``scp_rq`` share ``scp_unit_operands`` and differ only in how
entries are ordered and dropped. ``scp_mac_queue`` keeps a valid bit per entry and a head pointer.
``scp_rq_queue`` keeps a head pointer and a count, since a killed slot's entries are always the
youngest. Each gives the shared module the entry a push fills, the entries dropped in the cycle
(popped, killed or empty), the order of its entries for the next cycle and their tags. A dropped entry
returns its operands to ``OPERAND_FULL`` unless the push of the same cycle fills it. With ``SPARE`` set
(``scp_mac``) the last port, when no entry asks for it, reads for the oldest operand of another port
that the request of its own port leaves out, and the operand records that its data comes from the
last port. ``scp_rq`` leaves ``SPARE`` clear.

.. table::

   ========================= ==============================================================
   Module                    Contents
   ========================= ==============================================================
   ``scp_mac_queue``         Entry fields, valid bits, head pointer, kill of entries
   ``scp_rq_queue``          Steps, head pointer, count, kill of entries, head operands
   ``scp_unit_operands``     Operand state, register and EG, the capture and push decisions
                             and the read requests, oldest entry first on each port
   ``scp_unit_store`` (4)    Operand data of one 64-bit lane
   ========================= ==============================================================

``scp_unit_operands`` turns each decision into a one-hot select per operand among the four bank write
buses and the port's read data, so a capture reaches the data registers through the bus compare and one
AND-OR level.

Requantize unit
~~~~~~~~~~~~~~~

``scp_rq`` executes ``scp.vrq`` in one pass over its groups. Per cycle it reads one EG each of the
accumulators (vs2), multipliers (vs1) and shifts (``pvs3``) and turns eight int32 elements into eight
int8 results. Four input EGs fill one output EG, which is merged with the old destination and written.
One instruction can fetch while the other drains the pipe, so back-to-back instructions keep one input
EG per cycle.

Fetch
  The oldest instruction that has not fetched all its steps sends one step per cycle into the operand
  queue. A step is an input EG with body elements (input EGs wholly below vstart or at or past vl are
  skipped), an output EG without body elements, or a read of v0 EG 0 by a masked instruction before its
  first step. Operands not ready when the step enters the queue wait for their EG on the write bus.
  While the accumulators are chained, the third entry fetches the multiplier and shift EGs two cycles
  early, so one lost read arbitration costs no cycle.
Stage A
  All four 17 x 17 partial products of each element (``scp_rq_mul``). Accumulator and multiplier are
  split into a signed high half and a low half with a zero sign bit, as in *Implementasi FFT Integer
  FPGA*, section "Implementasi pengganda lebar". The pair -2^31 x -2^31 is flagged here.
Stage B
  A 4:2 compressor and a compound adder (``scp_rq_sum``). The result keeps product bits 62 to 31, as in
  sections "Pemotongan kedalaman bit dari atas" and "Pemotongan bit dari bawah" of the same article.
  Bit 63 differs from bit 62 only for -2^31 x -2^31, which the article avoids by never using the most
  negative coefficient, and which is saturated here to 2^31 - 1 from the stage A flag. The carry into bit
  31 and the vxrm rounding bit, both from the low 31 bits, pick the sum, sum + 1 or sum + 2 of the high
  bits.
Stage S
  The arithmetic shift by the low five bits of the shift element, with its rounding bit as carry-in of a
  34-bit add of the zero point (``scp_rq_clip``). Operand ranges are not limited in advance, unlike the
  fixed-point FFT of *FFT Algoritmalarının FPGA Üzerinde Gerçeklenmesi*, section 4.2.2, and this sum
  cannot overflow, so the ``vsadd`` saturation and both ``vnclip`` steps reduce to one clamp to
  -128..127. The stage applies the element policy (``scp_mask_elem``), finds the first saturating active
  element, merges the result bytes with the old destination EG and pushes the output EG into
  ``scp_perm_wbuf``. The last write of an instruction always belongs to the oldest slot.

.. table:: Pipeline from a source EG on the write bus in cycle c

   ====== =====================================================================
   Cycle  Work
   ====== =====================================================================
   c      The operand queue captures the EG.
   c+1    Stage A
   c+2    Stage B
   c+3    Stage S. The output EG enters the write buffer.
   c+4    Write request, granted in the same cycle when the bank is free
   ====== =====================================================================

The latency from read grant to write grant is 4 cycles. Behind a producer that writes one accumulator EG
per cycle from c0, the first output EG is written in c7, or in c8 when the producer's EG 7 write in c7
takes the same bank. The pipe stops only while stage S holds an output EG and the write buffer is full.

Saturation and traps
  An element saturates when the multiply, the zero-point add or either narrowing saturates, and only
  active elements count. With ``rqsat_en`` clear, saturation sets ``done_vxsat``. With it set, the first
  saturating active element is reported on ``st`` with cause 24, tval 0 and its index, and
  ``done_vxsat`` is clear. Elements from it on keep their old values, including the rest of the output
  EG being assembled, every later output EG is written as a copy of the old one, and steps fetched after
  the trap read no sources. Without a saturation a clear ``st`` leaves when the last step leaves stage S.
Reports
  ``rdone`` follows when the last step leaves the operand queue. Decode sets ``rd_vd`` for every
  trappable instruction, so every read, including old destination EGs for cut elements, is made by then.
  ``done`` follows the write grant of the last output EG. No report of a killed instruction is
  registered from the kill cycle on.
In place
  vd equal to vs2 needs no special handling. Renaming gives vd new registers, so the cut, prestart,
  inactive and tail elements are merged from the first registers of the old vs2 group, which are held
  until ``rdone``. After a trap at element i the committed vd holds the results below i and the old
  accumulator bytes from byte i on, which is where every accumulator from element i on lies, so the
  resumed instruction reads them through the committed map. Prestart elements of its first input EG are
  computed from result bytes but are inactive, so they neither saturate nor reach vd.

Permutation unit
~~~~~~~~~~~~~~~~

``scp_perm`` takes one instruction at a time. The step planner (``scp_perm_plan``) issues one step per
cycle, each naming up to four EG reads and at most one destination EG, into the fetch queue
(``scp_perm_fetch``). Each read port sends one request per cycle from a register for the oldest step
that needs it, and the request waits in the register-file arbiter until its EG is ready, so the unit
never captures. A step whose operands are all held passes a datapath stage (``scp_perm_exec`` and
``scp_mask_elem``) and a merge stage into the write buffer. Queue, stages and buffer advance together
whenever the buffer has room. Dispatch is accepted again in the cycle after the last step of the
previous instruction has been planned.

``scp_perm_exec`` contains the datapath stage and the register that ends it. The slide funnel
(``scp_perm_slide``), gather sweep (``scp_perm_gather``) and compress network (``scp_perm_compress``)
register their own results, and ``scp_perm_exec`` registers the step kind and the word that a splat,
``vmv.s.x`` or a reduction head writes to every element. The select by kind sits at the start of the
merge stage.

.. table:: Steps

   ======================================= ========================================================
   Instructions                            Steps
   ======================================= ========================================================
   Reductions, ``vmv.s.x``                 Destination EGs 1 to 3 (tail), then for a reduction one
                                           per source EG below vl, then EG 0
   Slides                                  One per destination EG, reading the two source EGs its
                                           elements come from
   ``vrgather.vx``, ``vrgather.vi``        One per destination EG, reading the source EG the index
                                           selects
   ``vrgather.vv``, ``vrgatherei16.vv``    For each destination EG with a body element, one per
                                           source EG, the last of which writes, and one for every
                                           other destination EG. ``vrgatherei16.vv`` at SEW 8
                                           writes in a step of its own after the sweep, because its
                                           second index EG takes the old-value port.
   ``vcompress.vm``                        One per source EG below vl, then one per destination EG
                                           not yet written
   ======================================= ========================================================

Reductions
  Every source element is widened to 32 bits (sign-extended for ``vredmin``, ``vredmax`` and
  ``vwredsum``, zero-extended otherwise), and inactive or tail elements are replaced by the identity of
  the operation. ``scp_perm_reduce`` combines the 32 values in a tree with one level per pipeline stage
  and folds the result into an accumulator that starts from vs1[0], truncated to the destination width.
  The EG 0 step waits at the head of the fetch queue until the result is valid, so the reduction
  pipeline holds one instruction at a time.
Slides
  An offset of r elements within an EG and q whole EGs is split at dispatch. Destination EG d takes
  source EGs d - q - 1 and d - q for a slide up (d + q and d + q + 1 down) through a 64-byte funnel. A
  source EG outside the vs2 group is not read and counts as zero. Offsets at or above VLMAX are detected
  on the full 32-bit value: ``vslideup`` then writes no body element and ``vslidedown`` writes zeros.
  ``vslideup`` keeps the elements below its offset by raising the policy vstart to min(max(vstart,
  offset), vl). ``vslidedown`` zeroes the elements whose source index reaches VLMAX. ``vslide1up`` and
  ``vslide1down`` slide by one and place x[rs1] in element 0 or element vl - 1.
Gathers
  A ``vrgather.vv`` step compares every index of destination EG d with the source EG being swept and
  keeps the matches in an accumulator of the merge stage. An index at or above VLMAX matches nothing, so
  its element stays zero. ``vrgather.vx`` and ``vrgather.vi`` read only the source EG that holds the selected
  element, or none when the index is out of range. No step searches for an index.
Compress
  A ``vcompress.vm`` step packs the selected elements of one source EG to the bottom and counts them.
  Each selected element moves down by the number of unselected elements below it, in five shift stages
  taking one bit of that distance each, lowest first, so no two elements meet. The merge stage appends
  them to a carry register and writes each full EG. After the last source step the planner resumes at
  the first destination EG not yet written and writes the partly filled EG and the tail.
Reports
  ``rdone`` follows when the last step leaves the fetch queue. ``done`` follows when the last entry of
  the instruction leaves the write buffer, which every writing or final step enters. The unit reports no
  status. The write buffer and the report register are in ``scp_perm_report``, shared with ``scp_mask``.

Mask unit
~~~~~~~~~

``scp_mask`` uses the planner structure, fetch queue and write buffer of ``scp_perm`` with two stages
between them. The policy stage applies the element policy and the logical operation and registers them
with the old destination EG. The result stage forms the prefix, count and merged EG.

.. table:: Steps

   ============================================== ==============================================
   Instructions                                   Steps
   ============================================== ==============================================
   Logical, ``vmsbf.m``, ``vmsif.m``, ``vmsof.m`` One per EG of the destination register, tail
                                                  bits written as ones
   ``viota.m``, ``vid.v``                         One per destination EG
   ``vcpop.m``, ``vfirst.m``                      One per mask EG below vl, writing nothing
   ============================================== ==============================================

The count of ``vcpop.m`` and ``viota.m`` and the found flag of ``vfirst.m`` and the set-first
instructions are registers of the result stage, cleared by the first step of each instruction. A step
adds the population count of its active bits, or for ``viota.m`` its prefix counts, to the running
count. ``vmsbf.m``, ``vmsif.m`` and ``vmsof.m`` find the first set bit of an EG with a prefix OR.
``vcpop.m`` and ``vfirst.m`` report their result on ``st`` from the last step, then ``done`` from the
write buffer. ``rdone`` is reported as in the permutation unit.

Load-store unit
~~~~~~~~~~~~~~~

``scp_lsu`` keeps up to 16 dispatched loads and stores in an instruction table in program order. Six
pointers walk it: the address check, the read-address generator, the old-value fetch, the load drain,
the out-of-order load drain and the store path. Each pointer passes over entries of the other kind, so
loads and stores proceed independently except where their byte ranges meet. Unit-stride, mask,
whole-register and fault-only-first accesses move whole 32-byte beats. Strided, indexed and segment
accesses (element accesses) run one element per cycle in the element engine ``scp_lsu_elem``. An entry
leaves the table from its head once both its reports have been sent and a load has written its last EG,
or a store has received its last B response.

.. table::

   ============================================= ========================================================
   Module                                        Contents
   ============================================= ========================================================
   ``scp_lsu_table``, ``scp_lsu_table_bank``     Dispatch, the pointers, ordering, the start of the
                                                 element engine, and the entries in four banks
   ``scp_lsu_check``, ``scp_lsu_check_range``    Address check and stepper, strided and indexed range
                                                 checks
   ``scp_lsu_rob``, ``scp_lsu_drain``            Read bursts with the reorder buffer, and the load drain
   ``scp_lsu_st``                                Store path
   ``scp_lsu_elem``                              Element engine sequence and merge
   ``scp_lsu_elem_addr``                         Element walk and address stage
   ``scp_lsu_elem_bus``                          AXI side of the element engine
   ``scp_lsu_report``                            ``rdone``, ``done``, ``st`` and bus-error reports
   ``scp_lsu_port``, ``scp_lsu_slice``           AXI channels, each leaving from a register
   ``scp_lsu_wbuf``                              Register-file write port, leaving from a register
   ``scp_lsu_fetch_entry``                       Read queue on one register-file port around one
                                                 ``scp_lsu_fetch``, marked with the table index (four,
                                                 one per port)
   ``scp_lsu_fetch_elem``                        The same, marked with one bit (three in
                                                 ``scp_lsu_elem``)
   ``scp_lsu_region``                            Compare of a granule range with the eight regions
   ============================================= ========================================================

The table is built from flip-flops, because every pointer reads it. Entry i is slot i mod 4 of bank i /
4. A bank keeps the access fields (``lsu_entry_t``, 206 bits per entry), the register numbers
(``lsu_regs_t``, 144 bits) and the read order of its entries, returns the entry at the slot of each of
seven readers (the six pointers and the head), and compares each entry's byte range with the ranges at
the read-address and store pointers. ``scp_lsu_table`` keeps the pointers, the per-entry flags and every
ordering decision.

A load or store is written at the tail pointer. A kill sets the tail to the head plus the kept entries at
the end of the kill cycle. Nothing is dispatched while ``kill`` is valid, since the window then holds
only the trapping instruction and older ones, all responded, and a load or store responds only after
its address check. Assertions check both rules.

Address check
  At dispatch the unit computes the byte range of the body elements (vstart to evl). The checker works
  on a copy of the entry at its pointer, taken one cycle ahead and not used in the cycle after the
  pointer moves, so it takes at most one entry every two cycles. In the second cycle after dispatch
  ``scp_lsu_check`` compares the whole range against the eight regions and tests the base for alignment.
  If the range lies inside one permitting region and the base is aligned, the ``st`` report leaves 3
  cycles after dispatch.
Stepping
  Otherwise the checker steps from vstart one granule per cycle. A step covers the elements up to the end
  of the current 32-byte granule and never crosses a 256-element group of v0, so at most 32 elements. It
  stops at the first active element that is misaligned, lies at or past 2^32 (a 33rd address bit from the
  dispatch sum of base and vstart), or lies in a granule that no region permits. A masked access reads
  the v0 EG it needs through the load mask port only once that EG is written, because v0 may come from a
  load still draining through the same queue. A fault shortens the access to the beats below the one
  that holds the faulting element. No beat at or past 2^32 is read or written, even for inactive
  elements, so a range running past 2^32 ends at 0xFFFFFFFF and one starting there is empty.
Reads
  ``scp_lsu_rob`` cuts a checked load into INCR bursts at 256-byte boundaries (at most eight beats,
  never crossing 4 KB). Each burst takes a free ARID, one of 16, and a free slot of eight rows in the
  reorder buffer (32 slots, 256 rows of 256 bits). A table maps each ID in use to its slot, and beat b
  is stored in row (slot, address bits [7:5]). R data is always accepted. The ID is freed by the last
  beat, but the slot only by the drain, so a late burst holds only its own slot.
Drain order
  A queue of slot numbers in program order lets the drain read the rows in order, one beat per cycle,
  and frees each slot after its last row. The table records each load's drain-order position of its
  first burst, so burst k sits at that position plus k. A slot drained out of order is marked drained
  and leaves without a read, one per cycle, when it reaches the head. A slot of a killed load is freed
  once its last beat has arrived, never from the head. The drained mark is cleared when a slot is
  allocated, so no slot is freed twice or leaves unread.
Read errors
  An R beat with SLVERR or DECERR is reported as a bus error one cycle after it is written into the
  reorder buffer, and the element engine reports its beats the same way, so read errors are captured in
  arrival order whichever sequencer drains the beat, even for a killed load. A read error goes ahead of a
  write error in the same cycle, and the status register keeps the first error until software clears
  it.
Drain
  ``scp_lsu_drain`` forms each destination EG from two consecutive beats rotated by base bits [4:0],
  merges it with the old destination and v0 through ``scp_mask_elem`` and writes it from its write
  buffer. The old value of an EG is read only when one of its elements keeps it (prestart, masked off
  under mu, tail under tu, or cut). The EGs of a load are written in increasing order, once each.
  Because a plain load may drain ahead of an older one, a killed entry of the four-entry write buffer
  can sit ahead of a live one. A kill therefore marks each killed entry dead in place, and a dead entry
  leaves from the head without a register-file grant, one per cycle.
Register-file writes
  Drain and element engine write through ``scp_lsu_wbuf``, an output register with a skid entry, which
  drops writes of killed tags. A load reports ``done`` only once its last write has left the buffer,
  because the window may reuse its tag after ``done``.
AXI channels
  ``scp_lsu_port`` passes each channel through a register slice with a skid entry, so no AXI input
  reaches a macro or control state and every valid and ready output leaves a register. AR, AW and W
  leave one cycle after the unit forms them, and R and B beats enter the unit one cycle after their
  handshake, at one beat per cycle. While the element engine runs it owns the read channels (loads) or
  the write channels (stores), and the owner changes only while its slices are empty.
Stores
  ``scp_lsu_st`` starts a store once ``cmt_tag`` is not older than its tag. It reads the store data and
  v0 EG by EG, rotates them into beats with byte strobes for the active body elements below the fault,
  and sends the bursts on AWID 0. W beats are sent as soon as they are formed, before or with their AW,
  in AW order. The limit of eight outstanding writes counts AW against B.

Out-of-order drain
  A load that reads no old value and no mask (unmasked, vstart 0, not cut, tail agnostic or empty) is
  marked bare at its check. A bare unit-stride load with bursts can be drained by the out-of-order
  sequencer, whose pointer stops at the first such load younger than the drain pointer whose bursts have
  all been requested and passes over element accesses. It works from a copy of that entry taken one
  cycle after its pointer arrives. The two sequencers share the merge stage, the reorder-buffer read port
  and the write buffer. An owner register gives the stage to one of them per cycle and selects the
  reorder-buffer read address. It passes to the out-of-order sequencer after a cycle in which the
  in-order one could not advance and the other could, and comes back when that load is written or
  stalls, so the older load waits for at most one younger load. A load drained ahead is marked in the
  table and the drain pointer passes over it.
Drain rules
  Each rule below is held by an assertion.

  * Both start conditions compare the live drain pointer with the live out-of-order pointer, never with
    the copy. At the copied load, the in-order sequencer takes it only if the other has not started it,
    so a load never has two sequencers (``one_sequencer_per_load``).
  * A copy is used only if its entry was not killed in the cycle the copy was read and the pointer has
    stayed on it since (``ahead_copy_live``). A kill stops either sequencer whose load is younger than
    the killed tag in the kill cycle.
  * The drained-ahead mark, like the element engine's started mark, is cleared at dispatch and at reset
    (``ahead_mark_once``, ``marks_clear_ahead``).
  * Each beat carries its sequencer, tag, table index, destination register and element context through
    the merge stage, and each sequencer keeps its own beat position and previous beat, so an owner
    switch changes only the next reorder-buffer read (``stage_keeps_load``).
  * Only unit-stride loads with bursts drain ahead (``ahead_unit_stride``).

Element accesses
  The bounding range of a strided or unit-stride segment access runs from the lower to the higher of
  base + vstart x stride and base + (evl - 1) x stride, plus the segment size less one. The check takes
  three registered steps (two 11 x 32 multiplies, the four adds, the region compare), so the ``st``
  report leaves 6 cycles after dispatch when the checker is free. It clears the access only when the
  range lies inside one permitting region between 0 and 2^32 - 1 and base and stride are multiples of
  the element size.
Indexed check
  An indexed access is checked one index EG per cycle. The checker reads the index EGs holding body
  elements through the load mask port, each once it is written, and reduces each EG's body indices to
  their minimum and maximum: cycle 1 at the index width in each 32-bit slot, cycles 2 and 3 halving the
  eight slots, cycle 4 forming base + minimum and base + maximum + segment size - 1 and keeping the
  wider range, cycle 5 comparing it with the regions. The access is cleared only when every range lies
  inside one permitting region below 2^32 and base and every body index are multiples of the element
  size. The mask is not read, so inactive body elements take part. An access of n index EGs reports
  ``st`` about n + 9 cycles after the checker takes it. Any other element access is checked element by
  element in the engine.
Early first-element fault
  An unmasked strided or segment store that fails its bounding-range check is also checked at its
  first active element, element vstart, every field for alignment and for the region of both granules
  it can touch. The address base + vstart x stride and the last byte of that segment are the first sum
  of the bounding-range check, so this check adds only two region compares beside the range compare,
  and a fault there is reported with the check, without waiting for the engine. A store whose base or
  stride is not a multiple of the element size takes the same three steps and is sent to the engine
  unless element vstart faults. The entry keeps the answered trap in its ``kept`` field, as its cause
  and address, because the handler can change the regions before the engine reaches the entry. The
  engine then walks no element of it. It repeats the kept trap at element vstart as its own report,
  which is dropped, and writes nothing. The assertion ``early_trap_agrees`` compares that report with
  the one sent, ``kept_trap_holds`` checks that the engine neither checks nor sends an element of such
  an entry, ``first_fault_early`` that a faulting first element is never left to the engine, and
  ``early_at_vstart`` that the report names element vstart and the kept address.
Element engine
  The engine runs an element access only at the table head, from a copy taken one cycle before it
  starts, once the paths it shares have drained (the reorder buffer, the drain and the old-value queue
  for a load, the store path for a store). It then owns the AXI read channels, ``rreq[0]`` and the write
  port (loads) or the AXI write channels (stores), and ``rreq[2]`` and ``rreq[3]``. The read ports are
  switched by two engine registers loaded from its next state (by the table's start register for
  ``rreq[0]`` in the start cycle), which also steer grants and data back. The load pipeline pointers
  stop at an element load until its last EG is written, and the store pointer at an element store until
  its last B response. For ordering, an element access covers all memory.

An element access goes through up to three phases:

#. The mask. For a masked access the v0 EGs up to evl are read into the engine (at most four).
#. The element check, for an access that the address check did not clear. Segments are walked in order
   from vstart, every field of an active segment in turn, each address tested for alignment and against
   the regions. The first fault ends the walk and its segment becomes the cut. A fault at segment i > 0
   of a fault-only-first load trims vl to i instead.
#. The access. A store waits for ``cmt_tag``, then walks the active segments below the cut in order and
   sends each field as a single transfer on AWID 0. A load walks its destination field by field and EG
   by EG, sends one read per active body element below the cut, and writes each EG once all its reads
   have returned, merged through ``scp_mask_elem``.

The element address is base + i x stride + f x EEW/8 for element i and field f (the segment size being
the stride of a unit-stride segment access), or base + index[i] + f x EEW/8 with the index
zero-extended from its EEW. It is formed 44 bits wide from a signed product, so an element below 0 or at
or past 2^32 faults. Misalignment is tested on the low bits and takes precedence. In the element check
each address is compared with the regions a cycle after it is formed, and elements issued in between
are discarded on a fault. A four-entry descriptor queue separates the element walk, which requests index
and data EGs, from the address stage. Each read takes the next of 16 ARIDs in turn and its data is
parked under its ID, so responses can return in any order and are taken into the EG in issue order. The
engine holds at most 16 reads and 8 writes outstanding.

A kill of the running access stops the walk in the kill cycle. An EG completed in the kill cycle is
dropped from the engine's write register, because the write buffer refuses a killed write only while
the kill is valid. The engine then waits in an abort state until every read it has sent has returned,
its read queues are empty and AR is idle, discards the responses and clears the counts of the open EG.
It gives up the channels only after the abort state, so an ARID is never reused while a response for it
can still come.

Reports
  A load reports ``rdone`` in the cycle after its address check when it reads no old value and no v0
  (unmasked, vstart 0, no trap, no tail or a tail under ta). Any other unit-stride load reports it once
  the reads of its last EG (old value and v0), including cut EGs, have returned. ``done`` follows the
  write of the last EG. An element load reports both when it has finished, and a store once it has read
  its last data EG. Reports are picked oldest first, one of each kind per cycle.
Kills
  Younger entries leave the table in the kill cycle. A killed load's outstanding burst keeps its ID and
  slot until its last beat arrives, and the AR channel completes a handshake already offered. An entry
  whose instruction has responded ignores kills, because a store or a finished load can stay in the
  table behind an older store's B response after the window has reused its tag.

Sub-module results
------------------

.. list-table:: Requantize unit testbench (``make test``)
   :header-rows: 1
   :widths: 60 12 28

   * - Case
     - Result
     - Batches
   * - First output EG behind a producer writing one accumulator EG per cycle from c0, at LMUL 1, 4, 8
     - c7
     - ``chain_lmul1``, ``chain_lmul4``, ``chain_lmul8``
   * - As above, with the producer's EG 7 in the same bank
     - c8
     - ``chain_bank_conflict``
   * - Two LMUL 4 instructions back to back (32 input EGs), from the first dispatch to the end
     - 38 cycles
     - ``throughput``

Sub-modules that are laid out alone were synthesized with ``make synth UNIT=<run>`` and timed with
``make sta UNIT=<run>`` at the slow corner before placement, against the 2,500 ps clock, with 1,000 ps
allowed between an input and an output port. An empty ``<run>_MACROS`` synthesizes in place the
sub-modules that the run otherwise takes as macros.

.. table:: Sub-modules synthesized alone

   =================================================== ======= ======== ====================================
   Run                                                 Cells   Slack    Worst path
   =================================================== ======= ======== ====================================
   ``scp_alu_exec``                                    32,146  297.8 ps ``ctrl_r`` through a lane to
                                                                        ``o_sat``, 1,452.2 ps. No port-to-port
                                                                        path, and inputs reach flops
                                                                        within 156.3 ps.
   ``scp_alu_pipe FLOW_VARIANT=whole``                 50,035  82.9 ps  ``u_exec.ctrl_r`` through a lane and
                                                                        the merge to ``o_write``, 1,667.1
                                                                        ps. Port to port ``i_kill`` to
                                                                        ``o_push``, 248.1 ps.
   ``scp_mac_queue scp_mac_queue_MACROS=``             35,922  465.6 ps ``i_push_eg`` to ``o_reading``. Each
                                                                        store 7,456 cells, the rest 6,098.
   ``scp_rq_queue scp_rq_queue_MACROS=``               32,550  806.8 ps Each store 5,720 cells, the rest
                                                                        9,670.
   ``scp_mac_mul``                                     43,695  94.5 ps  ``i_sew`` through the multipliers
                                                                        and the carry-save levels into the
                                                                        stage register
   ``scp_mac_sum``                                     3,573   635.8 ps Port to port ``i_total`` to
                                                                        ``o_result``, 364.2 ps
   ``scp_mac scp_mac_MACROS= scp_mac_queue_MACROS=``   107,085 89.5 ps  Read data through the head pick, the
                                                                        multipliers and the carry-save
                                                                        levels
   ``scp_rq scp_rq_MACROS= scp_rq_queue_MACROS=``      114,541 426.1 ps Read data through the operand queue
                                                                        head and stage A. Operand queue 28%
                                                                        of the area, the eight multipliers
                                                                        43%.
   ``scp_perm_exec scp_perm_exec_MACROS=``             43,434  357.8 ps Step input through the compress
                                                                        network. Gather 27,152 cells,
                                                                        compress 7,044, slide 6,718,
                                                                        ``scp_perm_exec`` 2,520.
   ``scp_perm scp_perm_MACROS= scp_perm_exec_MACROS=`` 113,925 583.7 ps Fetch-queue head pointer through the
                                                                        compress network
   ``scp_lsu_table_bank``                              20,081  567.1 ps Port to port ``i_st_lo`` to
                                                                        ``o_meets_st``, 432.9 ps
   ``scp_lsu_table FLOW_VARIANT=whole``                97,587  193.5 ps Port to port ``i_res_idx`` to
                                                                        ``o_res_early``, 565.8 ps. 18,601
                                                                        cells of its own, 19,667 to 19,898
                                                                        per bank.
   =================================================== ======= ======== ====================================

* In ``scp_mac_mul`` the path from the stage register through the adder to ``o_total`` has 135.7 ps of
  slack and takes 1,614 ps, because synthesis maps the adder for area without seeing the port delays.
  The result pick and merge follow in the same cycle, so the path is checked in the run of ``scp_mac``,
  with 352.7 ps of slack into the vxsat flags and 421.1 ps through the merge into the write buffer.
* The ``scp_mac`` figures were taken without the register that keeps a and b for the odd half of a
  widening step (512 flops) and its select at the head, which have not been synthesized. That select
  comes before the read-data select, off the path from the read data. ``scp_mac`` has not been laid out.
* The execute register to write buffer path of the ALU is timed in full only in the run of ``scp_alu``.
  In a run of ``scp_alu_pipe`` taking ``scp_alu_exec`` as a macro it starts at the macro outputs, and
  the merge adds about 400 ps. That run, and the run of ``scp_lsu_table`` with the bank as a macro, need
  the layout of the macro first and have not been made.
