Scarp-VPU interface specification
=================================

``scp_vpu`` is a RISC-V vector coprocessor. It executes the integer instructions of the RISC-V "V"
Vector Extension, version 1.0, at element widths (SEW) of 8, 16 and 32 bits, and two custom instructions:
a four-way int8 dot product and a fused requantize. A scalar core sends it committed vector instructions
with their scalar operands over the issue port and receives exactly one response per instruction, in
program order. Memory is reached through one AXI4 master with 256-bit data and 32-bit physical
addresses. The block runs on one clock with one synchronous active-low reset.

This document specifies what is seen at the ports and in the CSRs. Where it refers to the vector
specification it means *The RISC-V "V" Vector Extension, Version 1.0*, cited by section number.

.. list-table:: Machine parameters
   :header-rows: 1

   * - Parameter
     - Value
   * - VLEN
     - 1024 bits (``vlenb`` = 128)
   * - ELEN
     - 32 bits
   * - Element group (EG)
     - 256 bits. Register r holds EGs 0 to 3, EG k being bytes 32k to 32k+31 of the register.
   * - Architectural vector registers
     - 32 (v0 to v31)
   * - XLEN of the scalar operands
     - 32 bits
   * - Physical address
     - 32 bits

Ports
-----

Every port is synchronous to the rising edge of ``i_clk``. A valid/ready pair transfers one item at a
rising edge at which both are high. No output valid depends combinationally on the matching ready input.

.. list-table:: Ports of scp_vpu
   :header-rows: 1
   :widths: 22 6 8 64

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - Clock
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_issue_valid``
     - in
     - 1
     - An instruction is offered
   * - ``o_issue_ready``
     - out
     - 1
     - The unit accepts the offered instruction
   * - ``i_issue_insn``
     - in
     - 32
     - Instruction word
   * - ``i_issue_opa``
     - in
     - 32
     - x[rs1], or x[rs3] for ``scp.vrq``
   * - ``i_issue_opb``
     - in
     - 32
     - x[rs2] (stride, the vtype operand of ``vsetvl``)
   * - ``o_resp_valid``
     - out
     - 1
     - A response is presented
   * - ``i_resp_ready``
     - in
     - 1
     - The core takes the response
   * - ``o_resp_trap``
     - out
     - 1
     - The response is a trap
   * - ``o_resp_cause``
     - out
     - 5
     - Trap cause, 0 on a clear response
   * - ``o_resp_data``
     - out
     - 32
     - Scalar result on a clear response, tval on a trap, 0 when there is neither
   * - ``o_axi_arvalid``, ``i_axi_arready``
     - out, in
     - 1, 1
     - AXI4 read address handshake
   * - ``o_axi_arid``, ``o_axi_araddr``, ``o_axi_arlen``, ``o_axi_arsize``, ``o_axi_arburst``
     - out
     - 4, 32, 8, 3, 2
     - AXI4 read address
   * - ``i_axi_rvalid``, ``o_axi_rready``
     - in, out
     - 1, 1
     - AXI4 read data handshake
   * - ``i_axi_rid``, ``i_axi_rdata``, ``i_axi_rresp``, ``i_axi_rlast``
     - in
     - 4, 256, 2, 1
     - AXI4 read data
   * - ``o_axi_awvalid``, ``i_axi_awready``
     - out, in
     - 1, 1
     - AXI4 write address handshake
   * - ``o_axi_awid``, ``o_axi_awaddr``, ``o_axi_awlen``, ``o_axi_awsize``, ``o_axi_awburst``
     - out
     - 4, 32, 8, 3, 2
     - AXI4 write address
   * - ``o_axi_wvalid``, ``i_axi_wready``
     - out, in
     - 1, 1
     - AXI4 write data handshake
   * - ``o_axi_wdata``, ``o_axi_wstrb``, ``o_axi_wlast``
     - out
     - 256, 32, 1
     - AXI4 write data
   * - ``i_axi_bvalid``, ``o_axi_bready``
     - in, out
     - 1, 1
     - AXI4 write response handshake
   * - ``i_axi_bid``, ``i_axi_bresp``
     - in
     - 4, 2
     - AXI4 write response
   * - ``o_irq_buserr``
     - out
     - 1
     - High while ``scpbuserr.ERR`` is set
   * - ``o_idle``
     - out
     - 1
     - No instruction in the unit and no AXI transaction outstanding

The AXI lock, cache, protection and QoS signals are not ports. The system ties them to normal,
non-exclusive, unprivileged data accesses.

Handshake rules
~~~~~~~~~~~~~~~

* Once ``i_issue_valid`` is high, it stays high with the word and operands unchanged until the
  instruction is accepted. The single exception is the withdrawal after a trap response described under
  `Trap responses`_.
* Once ``o_resp_valid`` is high, it stays high with ``o_resp_trap``, ``o_resp_cause`` and
  ``o_resp_data`` unchanged until the response is taken. At most one response is taken per cycle.
* ``i_resp_ready`` may be held low for any time, but it must not wait for ``o_issue_ready``, because a
  full unit can only drain by sending responses.
* The AXI channels follow the AMBA AXI4 protocol. ``o_axi_rready`` and ``o_axi_bready`` are high in every
  cycle outside reset, because every read burst has reorder space reserved before its address is sent.

Reset
-----

The unit is reset by holding ``i_rst_n`` low at one or more rising edges of ``i_clk``. While ``i_rst_n``
is low, ``o_issue_ready``, ``o_resp_valid``, ``o_axi_arvalid``, ``o_axi_awvalid``, ``o_axi_wvalid``,
``o_axi_rready`` and ``o_axi_bready`` are held low combinationally, so no transfer completes on any port
at an edge where reset is sampled. After the first such edge, ``o_idle`` is high, ``o_irq_buserr`` is
low and ``o_resp_trap``, ``o_resp_cause`` and ``o_resp_data`` are 0. The AXI ID, address, control, data
and strobe outputs are not reset and are unspecified while their valid is low.

Reset abandons every accepted instruction without a response and every AXI transaction in any state.
The AXI interconnect and slave must therefore be reset together with the unit, and no response to a
transaction issued before the reset may arrive after it. Reset is the only clock domain and reset domain
of the block, so no part of it can be reset alone.

In the first cycle in which ``i_rst_n`` is high, ``o_issue_ready`` is high, so an instruction offered in
that cycle is accepted at the next edge.

The CSRs take the reset values listed under `CSRs`_. The contents of the vector registers after reset are
unspecified. A test must write a register before it compares it, and a reference model must treat the
old value of an unwritten register as unknown wherever it is kept (undisturbed elements).

Issue and response protocol
---------------------------

Instruction classes
~~~~~~~~~~~~~~~~~~~

The core sends an instruction after it has committed it. It sends:

* every vector instruction (major opcode OP-V 0x57, LOAD-FP 0x07 and STORE-FP 0x27 with a vector width,
  and custom-2 0x5B), and
* every CSR instruction (SYSTEM 0x73 with funct3 other than 000) whose CSR number is one of the unit's.

Any other word that is accepted receives an illegal-instruction trap. The core drives the operands as
follows.

.. list-table:: Scalar operands
   :header-rows: 1

   * - Instruction
     - ``i_issue_opa``
     - ``i_issue_opb``
   * - ``.vx`` forms, ``vmv.v.x``, ``vmv.s.x``, slides by x[rs1], ``scp.vqdot*.vx``
     - x[rs1]
     - unused
   * - Loads and stores
     - x[rs1] (base address)
     - x[rs2] (stride)
   * - ``vsetvli``, ``vsetvl``
     - x[rs1] (AVL)
     - x[rs2] (``vsetvl`` only)
   * - ``scp.vrq``
     - x[rs3] (zero point)
     - unused
   * - ``csrrw``, ``csrrs``, ``csrrc``
     - x[rs1]
     - unused
   * - Immediate forms (``.vi``, ``vsetivli``, ``csrr*i``)
     - unused, the unit takes the immediate from the word
     - unused

Responses
~~~~~~~~~

Every accepted instruction receives exactly one response, in the order in which the instructions were
accepted, except the instructions discarded by a trap, which receive none. A clear response has
``o_resp_trap`` low and ``o_resp_cause`` 0. Its ``o_resp_data`` is defined in the following table and is
0 for every other instruction.

.. list-table:: Scalar results
   :header-rows: 1

   * - Instruction
     - ``o_resp_data``
   * - ``vsetvli``, ``vsetivli``, ``vsetvl``
     - The new vl
   * - CSR instruction
     - The value of the CSR before the instruction
   * - ``vmv.x.s``
     - Element 0 of vs2, sign-extended from SEW to 32 bits
   * - ``vcpop.m``
     - The number of active set mask bits
   * - ``vfirst.m``
     - The index of the first active set mask bit, or 0xFFFF_FFFF

The core holds back the retirement of younger scalar instructions until a vector instruction's response
arrives. Younger vector instructions are issued without waiting.

Trap responses
~~~~~~~~~~~~~~

A trap response has ``o_resp_trap`` high, the cause in ``o_resp_cause`` and tval in ``o_resp_data``. Let T
be the trapping instruction and t the cycle in which its response is taken.

* Every instruction accepted before t that is younger than T is discarded and receives no response.
  Because responses are in order, these are all the instructions in the unit other than T.
* ``o_issue_ready`` is low from the cycle in which ``o_resp_valid`` rises with ``o_resp_trap`` high, or
  earlier, through cycle t+1. No instruction is accepted in that time.
* In cycle t+1 the core must drop ``i_issue_valid``, withdrawing any instruction it was offering. The
  withdrawn instruction was younger than T and the core re-sends it, if at all, after the trap handler.
* The first instruction of the trap handler, offered from cycle t+2 on, is accepted no later than cycle
  t+8, however many instructions were in flight.

Because nothing is accepted while the trap response is presented, the discarded instructions are
exactly those accepted before ``o_resp_valid`` rose for T.

The state after a trap of T is defined under `Traps`_.

Timing bounds
~~~~~~~~~~~~~

The reference event of an instruction is the write of its last destination EG (for a trap, the write of
the EG that holds the first offending element). For an instruction without a vector destination it is
the read of its last vector source EG, and for one with neither (CSR access, ``vset{i}vl{i}``) it is its
acceptance. A read or write of ``vxsat`` or ``vcsr`` waits for every older instruction to complete, so
its reference event is the later of its acceptance and the write of the last destination EG of every
older instruction.

.. list-table:: Bounds
   :header-rows: 1

   * - Bound
     - Value
   * - ``o_resp_valid`` for an instruction rises after the later of its reference event and the taking
       of the previous response, by at most
     - 12 cycles
   * - First handler instruction offered from t+2 accepted by
     - t+8

``vset{i}vl{i}``, CSR accesses and instructions that update no element are answered without waiting for
room in the instruction window, so their bound holds behind a full window. The EG writes are observed
on the register-file write bus (``vrf_wbus``), which the top-level testbench probes.

Outside a trap, ``o_issue_ready`` may be low for any number of cycles while the issue queue or the
instruction window is full. Every accepted instruction receives its response, or is discarded by a trap,
provided that the core takes responses and the AXI slave answers every transaction.

Scalar and vector memory
~~~~~~~~~~~~~~~~~~~~~~~~

The unit does not see scalar memory accesses, so ordering between them and vector accesses is the core's
job. The core holds a scalar load that may overlap an unfinished vector store, and a scalar store that may
overlap any unfinished vector access, until ``o_idle`` is high. A scalar store must be visible in memory
before the core sends a younger vector instruction that may access the same bytes. The testbench core
waits for ``o_idle`` before every scalar memory access.

``o_idle`` is high in a cycle when every instruction accepted in an earlier cycle has received its
response (or was discarded) and has finished every register write, and no AXI transaction is
outstanding. An instruction accepted in the same cycle is not reflected, so the core reads ``o_idle``
only after it has stopped issuing.

Instruction set
---------------

Encodings and semantics of the standard instructions are those of the vector specification. This section
lists what the unit implements and states every choice that the vector specification leaves to the
implementation.

Supported standard instructions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

All integer operand forms (``.vv``, ``.vx``, ``.vi``, ``.wv``, ``.wx``, ``.wi``, ``.vf2``, ``.vf4``,
``.vvm``, ``.vxm``, ``.vim``, ``.vs``, ``.vm``, ``.mm``, ``.m``) listed for these instructions in the vector
specification are supported. No floating-point instruction is supported.

.. list-table::
   :header-rows: 1
   :widths: 12 58 30

   * - Section
     - Instructions
     - Group
   * - 6
     - ``vsetvli``, ``vsetivli``, ``vsetvl``
     - Configuration
   * - 7.4
     - ``vle8.v``, ``vle16.v``, ``vle32.v``, ``vse8.v``, ``vse16.v``, ``vse32.v``, ``vlm.v``, ``vsm.v``
     - Unit-stride
   * - 7.5
     - ``vlse8.v``, ``vlse16.v``, ``vlse32.v``, ``vsse8.v``, ``vsse16.v``, ``vsse32.v``
     - Strided
   * - 7.6
     - ``vluxei{8,16,32}.v``, ``vloxei{8,16,32}.v``, ``vsuxei{8,16,32}.v``, ``vsoxei{8,16,32}.v``
     - Indexed
   * - 7.7
     - ``vle8ff.v``, ``vle16ff.v``, ``vle32ff.v`` and the segment forms ``vlseg{2..8}e{8,16,32}ff.v``
     - Fault-only-first
   * - 7.8
     - Unit-stride, strided and indexed segment loads and stores, EEW 8, 16 and 32
     - Segment
   * - 7.9
     - ``vl{1,2,4,8}re{8,16,32}.v``, ``vs{1,2,4,8}r.v``
     - Whole register
   * - 11.1 to 11.9
     - ``vadd``, ``vsub``, ``vrsub``, ``vwaddu``, ``vwadd``, ``vwsubu``, ``vwsub``, ``vzext``,
       ``vsext``, ``vadc``, ``vmadc``, ``vsbc``, ``vmsbc``, ``vand``, ``vor``, ``vxor``, ``vsll``,
       ``vsrl``, ``vsra``, ``vnsrl``, ``vnsra``, ``vmseq``, ``vmsne``, ``vmsltu``, ``vmslt``,
       ``vmsleu``, ``vmsle``, ``vmsgtu``, ``vmsgt``, ``vminu``, ``vmin``, ``vmaxu``, ``vmax``
     - Integer arithmetic
   * - 11.10, 11.12 to 11.14
     - ``vmul``, ``vmulh``, ``vmulhu``, ``vmulhsu``, ``vwmul``, ``vwmulu``, ``vwmulsu``, ``vmacc``,
       ``vnmsac``, ``vmadd``, ``vnmsub``, ``vwmaccu``, ``vwmacc``, ``vwmaccsu``, ``vwmaccus``
     - Integer multiply
   * - 11.11
     - ``vdivu``, ``vdiv``, ``vremu``, ``vrem``
     - Integer divide
   * - 11.15, 11.16
     - ``vmerge``, ``vmv.v.v``, ``vmv.v.x``, ``vmv.v.i``
     - Merge and move
   * - 12.1, 12.2, 12.4, 12.5
     - ``vsaddu``, ``vsadd``, ``vssubu``, ``vssub``, ``vaaddu``, ``vaadd``, ``vasubu``, ``vasub``,
       ``vssrl``, ``vssra``, ``vnclipu``, ``vnclip``
     - Fixed point
   * - 12.3
     - ``vsmul``
     - Fixed-point multiply
   * - 14.1, 14.2
     - ``vredsum``, ``vredmaxu``, ``vredmax``, ``vredminu``, ``vredmin``, ``vredand``, ``vredor``,
       ``vredxor``, ``vwredsumu``, ``vwredsum``
     - Reductions
   * - 15.1 to 15.6, 15.8, 15.9
     - ``vmand``, ``vmnand``, ``vmandn``, ``vmxor``, ``vmor``, ``vmnor``, ``vmorn``, ``vmxnor``,
       ``vcpop.m``, ``vfirst.m``, ``vmsbf.m``, ``vmsif.m``, ``vmsof.m``, ``viota.m``, ``vid.v``
     - Mask
   * - 16.1
     - ``vmv.x.s``, ``vmv.s.x``
     - Scalar move
   * - 16.3 to 16.5
     - ``vslideup``, ``vslidedown``, ``vslide1up``, ``vslide1down``, ``vrgather``,
       ``vrgatherei16``, ``vcompress``
     - Permutation
   * - 16.6
     - ``vmv1r.v``, ``vmv2r.v``, ``vmv4r.v``, ``vmv8r.v``
     - Whole register move

vtype and vl
~~~~~~~~~~~~

The fields of vtype are those of section 3.4. The unit supports SEW 8, 16 and 32 and LMUL 1/4, 1/2, 1,
2, 4 and 8, with fractional LMUL only where SEW <= LMUL x 32. ``vset{i}vl{i}`` sets ``vtype.vill``, and
clears every other vtype bit and vl, when the requested vtype has any of:

* vsew of 3 or more (SEW 64 and the reserved values),
* vlmul 100 (reserved) or 101 (LMUL 1/8),
* vlmul 110 (LMUL 1/4) with SEW 16 or 32, or vlmul 111 (LMUL 1/2) with SEW 32,
* a reserved bit or the vill bit set (bits 31 to 8 of x[rs2] for ``vsetvl``, zimm bits 10 to 8 for
  ``vsetvli``, zimm bits 9 and 8 for ``vsetivli``).

Otherwise VLMAX = LMUL x 1024 / SEW and the new vl is:

.. list-table::
   :header-rows: 1

   * - rs1 field (``vsetvli``, ``vsetvl``)
     - rd field
     - New vl
   * - not x0
     - any
     - min(AVL, VLMAX), AVL being x[rs1] as an unsigned number
   * - x0
     - not x0
     - VLMAX
   * - x0
     - x0
     - min(old vl, VLMAX)

``vsetivli`` takes AVL from the 5-bit immediate in bits 19 to 15 and follows the first row.

Legality checks
~~~~~~~~~~~~~~~

An instruction receives an illegal-instruction trap (cause 2, tval the instruction word) when any of the
following holds, checked against the vtype, vl and vstart that are in force for it in program order.

1. The word is not a supported instruction. This includes LOAD-FP and STORE-FP with a scalar width or
   EEW 64, mew (bit 28) set, the floating-point forms OPFVV and OPFVF, unassigned funct6 values, the
   unit-stride lumop or sumop values other than those of 7.4, 7.7 and 7.9, ``vsetvl`` (bits 31 and 30
   equal to 10) with bits 29 to 25 other than 0, and SYSTEM with funct3 000 or 100.
2. ``vtype.vill`` is set and the instruction depends on vtype. Only ``vset{i}vl{i}``, whole-register
   loads, stores and moves and CSR instructions do not.
3. An effective element width above 32 is needed (a widening or narrowing instruction at SEW 32, a
   ``.w`` operand at SEW 32), a source EEW below 8 is needed (``vzext.vf4`` and ``vsext.vf4`` at SEW 8
   or 16, any ``.vf8``), or an EMUL lies outside 1/8 to 8 (a widening instruction at LMUL 8, a load or
   store whose EEW/SEW x LMUL is out of range).
4. A register group number is not a multiple of its EMUL (for EMUL above 1), a group would run past
   v31, or the fields of a segment access take more than eight registers (nf x EMUL above 8, a
   fractional EMUL counting as 1).
5. The operand overlap rules of section 5.2, the masking rule of section 5.3 (a masked instruction whose
   destination is not a mask and overlaps v0), or an overlap rule stated for the instruction itself is
   broken. For a narrowing instruction (``vnsrl``, ``vnsra``, ``vnclipu``, ``vnclip``) vd may overlap
   the vs2 group only when vd equals vs2, at every LMUL, fractional ones included. Any overlap of vd
   with the narrow vs1 group is legal.
6. A whole-register instruction has a register count other than 1, 2, 4 or 8, has vm clear, or (for
   ``vs{n}r.v``) a width other than 8 bits. ``vlm.v`` and ``vsm.v`` have vm clear, more than one field or
   a width other than 8 bits.
7. vstart is not zero for a reduction, ``vcpop.m``, ``vfirst.m``, ``vmsbf.m``, ``vmsif.m``,
   ``vmsof.m``, ``viota.m`` or ``vcompress.vm``.
8. A custom instruction breaks a rule of `Custom instructions`_.
9. A CSR instruction names a CSR that is not the unit's, or would write a read-only CSR. ``csrrw`` and
   ``csrrwi`` always write. ``csrrs`` and ``csrrc`` with rs1 = x0, and ``csrrsi`` and ``csrrci`` with a zero
   immediate, do not.

Sources may overlap one another, and a masked instruction may read v0 as a source as well, even where
the two reads have different element widths, which section 5.2 reserves. Such an instruction is legal
and reads each operand at its own width.

An illegal instruction changes nothing, not even vstart.

Element policy
~~~~~~~~~~~~~~

The body, prestart, tail, active and inactive elements are those of section 5.4. Every destination
element of an instruction is one of the following.

.. list-table::
   :header-rows: 1

   * - Element
     - Value written
   * - Active
     - The result
   * - Inactive, ``vma`` = 1
     - All ones
   * - Inactive, ``vma`` = 0
     - Old value
   * - Tail, ``vta`` = 1, and every tail bit of a mask destination
     - All ones
   * - Tail, ``vta`` = 0, destination not a mask
     - Old value
   * - Prestart (below vstart)
     - Old value

The tail runs to the end of the destination register group, or to the end of the register for
fractional LMUL. An instruction with vl = 0, or with vstart at or past vl, updates no element and writes
nothing. This rule does not apply to ``vmv.x.s``, which returns element 0 even then, or to whole-register
moves, loads and stores, which use their own element count (below).

vstart
~~~~~~

vstart holds an element index of up to 10 bits (1023 is the last element at SEW 8, LMUL 8). Every vector
instruction that is not discarded and does not trap leaves vstart at 0, including ``vset{i}vl{i}``. CSR
instructions do not change it except by writing it. An instruction started with a non-zero vstart leaves
the elements below vstart untouched in its destination and, for a store, in memory. Arithmetic
instructions accept any vstart (except those in legality check 7). A trap sets vstart to the index of the
first offending element.

Loads and stores
~~~~~~~~~~~~~~~~

Loads and stores access memory in element order as seen by the program, so a trap at element i leaves
every active element below i loaded or stored and no element from i on. The element address and
element width used for misalignment, region checks and tval are:

.. list-table::
   :header-rows: 1

   * - Access
     - Element count
     - Element width
   * - Unit-stride, fault-only-first
     - vl
     - EEW of the instruction
   * - Strided, segment (counted in segments, each of nf elements)
     - vl
     - EEW of the instruction
   * - Indexed, indexed segment
     - vl
     - SEW (the index takes the EEW of the instruction)
   * - ``vlm.v``, ``vsm.v``
     - ceil(vl / 8)
     - 8 bits
   * - ``vl{n}re{eew}.v``
     - n x 1024 / EEW
     - EEW
   * - ``vs{n}r.v``
     - n x 128
     - 8 bits

Element i of a strided access is at base + i x x[rs2], with the stride signed. Element i of an indexed
access is at base + index[i], with the index zero-extended from its EEW. Field f of a segment is at
f x EEW/8 above the segment's address, and segment i of a unit-stride segment access is at base + i x nf
x EEW/8. These sums are taken without wrapping. A segment is checked whole, every field in order, before
any of it is accessed, so a trap leaves vstart at the faulting segment and no field of it loaded or
stored.

Whole-register loads and stores and ``vmv{n}r.v`` ignore vl and vtype and work while vill is set. Their
elements are never inactive or tail. ``vmv{n}r.v`` counts vstart in elements of SEW (8 bits while vill
is set). ``vlm.v`` writes the bytes at and past ceil(vl / 8) of its destination as all ones.

An element of a load or store faults when it is active, it is at or past vstart, and either:

* its address is not a multiple of its width in bytes (cause 4 for a load, 6 for a store), or
* its address is below 0 or its last byte is at or above 2^32 (cause 5 for a load, 7 for a store), or
* no single enabled region permits the access for every byte of it (cause 5 for a load, 7 for a store,
  see `Memory regions`_).

Misalignment is checked first, on the address modulo 2^32. Inactive and tail elements never fault. The
instruction traps at its lowest-indexed faulting element, with tval the element address modulo 2^32.

A load writes its destination only for active elements below the fault, and every element from the fault
on keeps its old value. A store writes memory only for active elements below the fault. Those writes can
reach AXI after the trap response (see `Ordering and collisions`_).

A fault-only-first load traps only when element 0 faults. When element i > 0 is the first to fault, the
load does not trap. It loads the elements below i, sets vl to i, treats the elements from i on as tail
elements under ``vta``, and leaves vstart at 0. Younger instructions see the new vl. The response is a
clear response with data 0.

Loads may read memory speculatively (see `AXI master`_), so memory reached through the unit must have no
read side effects.

Custom instructions
-------------------

The custom instructions use the custom-2 major opcode (0x5B). Both require SEW 32 (so LMUL is 1, 2, 4 or
8) and vtype with vill clear. vm has the meaning of the standard instructions (1 unmasked, 0 masked by
v0).

.. list-table:: Encodings
   :header-rows: 1

   * - Instruction
     - 31:26
     - 25
     - 24:20
     - 19:15
     - 14:12
     - 11:7
     - 6:0
   * - ``scp.vqdot.vv vd, vs2, vs1, vm``
     - 000000
     - vm
     - vs2
     - vs1
     - 000
     - vd
     - 1011011
   * - ``scp.vqdot.vx vd, vs2, rs1, vm``
     - 000000
     - vm
     - vs2
     - rs1
     - 100
     - vd
     - 1011011
   * - ``scp.vqdotus.vv`` / ``.vx``
     - 000001
     - vm
     - vs2
     - vs1 / rs1
     - 000 / 100
     - vd
     - 1011011
   * - ``scp.vqdotu.vv`` / ``.vx``
     - 000010
     - vm
     - vs2
     - vs1 / rs1
     - 000 / 100
     - vd
     - 1011011
   * - ``scp.vrq vd, vs2, vs1, rs3, vm``
     - rs3 (31:27), 0 (26)
     - vm
     - vs2
     - vs1
     - 001
     - vd
     - 1011011

Any other custom-2 word is illegal: funct3 other than 000, 001 and 100, a funct6 other than those above
with funct3 000 or 100, and ``scp.vrq`` with bit 26 set.

Dot product
~~~~~~~~~~~

For every active element i, with byte k of a 32-bit value being its bits 8k+7 to 8k:

.. code-block:: text

   vd[i] = vd[i] + sum over k = 0..3 of a(vs2[i].byte[k]) * b(op.byte[k])

where op is vs1[i] for ``.vv`` and x[rs1] for every i for ``.vx``. The byte types are:

.. list-table::
   :header-rows: 1

   * - Instruction
     - a (vs2 bytes)
     - b (vs1 or rs1 bytes)
   * - ``scp.vqdot``
     - signed
     - signed
   * - ``scp.vqdotus``
     - signed
     - unsigned
   * - ``scp.vqdotu``
     - unsigned
     - unsigned

vd, vs2 and vs1 have EEW 32 and EMUL LMUL and may overlap each other. The sum is taken exactly and vd[i]
is signed in all three forms. An element overflows when the exact sum lies outside -2^31 to 2^31-1. With
``scptrap.DOTOVF`` clear the result wraps to 32 bits and nothing else happens (vxsat is not set). With it
set, the instruction traps with cause 25 and tval 0 at its first overflowing active element. Inactive,
prestart and tail elements never overflow, and an instruction with no overflowing active element
responds clear. A dot product whose accumulator the unit can show to be too small to overflow may
respond before its last EG is written. Its response and results are those it would have had otherwise.

Requantize
~~~~~~~~~~

``scp.vrq`` reads vs2 (the int32 accumulators), vs1 (the multipliers), the group that follows vs1,
vs1+LMUL (the shifts), all with EEW 32 and EMUL LMUL, and x[rs3] (the zero point). It writes vd with EEW 8
and EMUL LMUL/4. For every active element i the result is exactly that of this sequence at SEW 32 under
the current vxrm, with every step applied to element i alone:

1. ``vsmul.vv``: a = vs2[i] x vs1[i], rounded and saturated as in section 12.3.
2. ``vssra.vv``: b = a shifted right arithmetically by the low 5 bits of shift[i], rounded as in section
   12.4.
3. ``vsadd.vx``: c = b + x[rs3], saturated to 32 bits.
4. ``vnclip.wi`` with shift 0: d = c saturated to 16 bits.
5. ``vnclip.wi`` with shift 0: vd[i] = d saturated to 8 bits.

An element saturates when step 1 (only -2^31 x -2^31), 3, 4 or 5 saturates. With ``scptrap.RQSAT`` clear
a saturation sets vxsat. With it set, the instruction traps with cause 24 and tval 0 at its first
saturating active element, and vxsat is left unchanged.

The register groups of ``scp.vrq`` must meet these rules, and the instruction is illegal otherwise:

* vs2 and vs1 are multiples of LMUL, and vs1 + 2 x LMUL <= 32.
* vd is a multiple of EMUL when EMUL is 2 (LMUL 8).
* vd overlaps neither the vs1 group nor the shift group.
* vd overlaps the vs2 group only when vd equals vs2.

The last rule is the narrowing rule of section 5.2 for a destination of EEW 8 and a source of EEW 32.
It allows the requantize to run in place, with the int8 results over the start of the accumulators. The
multiplier and shift groups are held to the stricter rule of no overlap at all. The table gives every
position of vd in a vs2 group at v8, with vs1 at v16.

.. list-table:: Overlap of vd with the source groups of ``scp.vrq``
   :header-rows: 1

   * - LMUL
     - EMUL of vd
     - vs2 group
     - Legal vd in the vs2 group
     - Illegal vd in the vs2 group
     - Illegal vd in the vs1 and shift groups
   * - 1
     - 1/4
     - v8
     - v8
     - none
     - v16, v17
   * - 2
     - 1/2
     - v8, v9
     - v8
     - v9
     - v16 to v19
   * - 4
     - 1
     - v8 to v11
     - v8
     - v9, v10, v11
     - v16 to v23
   * - 8
     - 2
     - v8 to v15
     - v8 (group v8, v9)
     - v10, v12, v14 (odd vd is misaligned)
     - v16 to v30 (the shift group is v24 to v31)

In place, a trap at element i leaves vd with the results below i and the old register contents from
byte i on, tail included, as for any trap. Accumulator j lies at bytes 4j to 4j+3 of the vs2 group, at
or past byte i for every j >= i, so the instruction resumed from vstart i reads exactly the
accumulators that it has not yet consumed.

Both custom instructions are illegal when masked (vm = 0) with vd overlapping v0.

CSRs
----

The CSRs are accessed with the standard CSR instructions. The response data is the old value. The write
value W is x[rs1] or the zero-extended immediate for ``csrrw`` and ``csrrwi``, old | x[rs1] for
``csrrs``, and old & ~x[rs1] for ``csrrc``, and likewise for the immediate forms. Bits that read 0 ignore
writes.

.. list-table:: CSR map
   :header-rows: 1
   :widths: 12 14 8 48 18

   * - Number
     - Name
     - Access
     - Fields
     - Reset
   * - 0x008
     - ``vstart``
     - RW
     - [9:0] element index
     - 0
   * - 0x009
     - ``vxsat``
     - RW
     - [0] saturation flag
     - 0
   * - 0x00A
     - ``vxrm``
     - RW
     - [1:0] rounding mode
     - 0
   * - 0x00F
     - ``vcsr``
     - RW
     - [2:1] vxrm, [0] vxsat (same state as those CSRs)
     - 0
   * - 0xC20
     - ``vl``
     - RO
     - [10:0] vector length
     - 0
   * - 0xC21
     - ``vtype``
     - RO
     - [31] vill, [7] vma, [6] vta, [5:3] vsew, [2:0] vlmul
     - 0x8000_0000
   * - 0xC22
     - ``vlenb``
     - RO
     - 128
     - 128
   * - 0x800
     - ``scptrap``
     - RW
     - [0] RQSAT requantize saturation trap enable, [1] DOTOVF dot-product overflow trap enable
     - 0
   * - 0x801
     - ``scpbuserr``
     - RW1C
     - [0] ERR, [1] WRITE (1 for a B response), [3:2] RESP
     - 0
   * - 0x802
     - ``scpbusaddr``
     - RO
     - [31:0] address of the first bus error
     - 0
   * - 0x810 + i
     - ``scprbase0`` to ``scprbase7``
     - RW
     - [31:5] first byte of region i, [4:0] read 0
     - 0
   * - 0x818 + i
     - ``scprlimit0`` to ``scprlimit7``
     - RW
     - [31:5] last 32-byte granule of region i (inclusive), [4:0] read 0
     - 0
   * - 0x820 + i
     - ``scprperm0`` to ``scprperm7``
     - RW
     - [0] R, [1] W
     - 0

Side effects and ordering:

* vl and vtype change only through ``vset{i}vl{i}``, a fault-only-first load that trims vl, and the
  restore of the trapping instruction's values on a trap. vstart is written by the rules under `vstart`_.
* A write to ``scpbuserr`` with W[0] = 1 clears the whole register. A write with W[0] = 0 has no
  effect. ``scpbusaddr`` keeps its value until the next error is captured.
* ``vxsat`` is set when an instruction that saturated (with ``scptrap.RQSAT`` clear for ``scp.vrq``) has
  both completed and had its response decided. A discarded instruction never sets it.
* A CSR write waits until the response of every older instruction has been decided. Older
  instructions therefore use the old value, and the write can never be undone by a trap. A response is
  decided when it enters the unit's response queue, which may be before the core takes it.
* A read or write of ``vxsat`` or ``vcsr`` waits until every older instruction has completed, so a read
  includes every older saturation.
* Reads of the other CSRs return the value in program order, so vl, vtype and vstart read as the older
  instructions left them.

Memory regions
--------------

Eight regions decide which addresses the unit may access. Region i permits a read of the byte at address
a when ``scprperm{i}.R`` is set and ``scprbase{i}`` <= a <= ``scprlimit{i}`` | 0x1F, and a write when
``scprperm{i}.W`` is set and the same range holds. A region whose base lies above its limit permits
nothing. After reset every region is disabled, so every active element of a load or store faults until
software sets a region up. An element that passes the alignment check lies in one 32-byte granule, so it
is permitted exactly when one region permits that granule.

A region write by a CSR instruction takes effect for instructions younger than it and for none older.

Traps
-----

.. list-table:: Trap causes
   :header-rows: 1

   * - Cause
     - Event
     - tval
     - vstart after the trap
   * - 2
     - Illegal instruction
     - Instruction word
     - Unchanged
   * - 4
     - Load element misaligned
     - Element address
     - Element index
   * - 5
     - Load element access fault
     - Element address
     - Element index
   * - 6
     - Store element misaligned
     - Element address
     - Element index
   * - 7
     - Store element access fault
     - Element address
     - Element index
   * - 24
     - ``scp.vrq`` saturation with ``scptrap.RQSAT`` set
     - 0
     - Element index
   * - 25
     - ``scp.vqdot*`` overflow with ``scptrap.DOTOVF`` set
     - 0
     - Element index

After a trap of instruction T:

* vstart holds the index of the first offending element (unchanged for cause 2), and vtype and vl are
  those in force for T.
* T's destination holds the new values of its active elements below vstart and the old values from
  vstart on. Inactive elements below vstart follow ``vma`` and prestart elements keep their old values.
  Tail elements keep their old values.
* Every younger instruction is discarded. It changes no vector register, CSR, vl, vtype, vstart or vxsat
  and sends no write to AXI. The only trace it can leave is a bus error of one of its reads (see `Bus
  errors`_).
* When several instructions would trap, only the oldest does, because the younger ones are discarded.

The handler can change what it needs and resume T from vstart. T then writes elements from vstart on
and keeps the elements below vstart as they are.

AXI master
----------

Bursts
~~~~~~

.. list-table::
   :header-rows: 1

   * - Access
     - Form
   * - Unit-stride, mask, fault-only-first and whole-register loads and stores
     - INCR bursts (AxBURST 01) of full 32-byte beats (AxSIZE 5), AxADDR aligned to 32 bytes, 1 to 8 beats
       (AxLEN 0 to 7). No burst crosses a 4 KB boundary.
   * - Strided, indexed and segment loads and stores
     - One single transfer per element (AxLEN 0), AxSIZE the element size and AxADDR the element address.

A load reads only beats that hold a byte of one of its body elements, and never a beat at or past the one
that holds its first faulting element. Reads may include inactive elements, which are discarded, and
loads may read before older instructions have received their responses. A strided, indexed or segment
load reads only active body elements below its first fault, and a segment load reads them field by
field, so its reads are not in element order. A store of these forms writes its elements in element
order, segment by segment.

A store sends nothing on AW or W until the response of every older instruction has been decided
(see `CSRs`_ for the term), so no older instruction can still trap. ``o_axi_wstrb``
is set for exactly the bytes of active body elements below the fault, so a beat inside a burst can carry no
strobe at all. The data on unstrobed byte lanes is unspecified.

IDs and outstanding transactions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Channel
     - Rule
   * - AR
     - At most 16 read bursts outstanding, each with its own ARID, so no two outstanding bursts share an ID
   * - R
     - Bursts of different IDs may return in any order and may be interleaved
   * - AW, W
     - AWID is always 0. At most 8 write bursts are outstanding. W beats follow the order of the AW bursts.
   * - B
     - One response per burst, in AW order

The slave must make a write visible to every read that it accepts after sending the write's B response.

Every AXI output of the unit leaves from a register, and every AXI input is registered before the unit
acts on it. An R beat or a B response is therefore used in the cycle after its handshake, and each
address and W beat reaches the port one cycle after the unit forms it. These registers hold one beat
and a skid beat per channel, so every channel still carries one beat per cycle.

Bus errors
~~~~~~~~~~

An RRESP or BRESP of SLVERR (10) or DECERR (11) is not a trap. The read data of an erroring beat is used
as received. When ``scpbuserr.ERR`` is clear, the error is captured: ERR is set, WRITE is 0 for R and 1
for B, RESP takes the response code, and ``scpbusaddr`` takes the address of the beat (ARADDR + 32 x beat
number, for a single transfer ARADDR) for R, or AWADDR for B. Later errors are not recorded until
software clears ERR. ``o_irq_buserr`` is high while ERR is set. OKAY and EXOKAY are not errors.

Bus errors are imprecise. They are reported for the reads of discarded loads as well, and a store's B
error can arrive long after the store's response.

Ordering and collisions
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests that meet
     - Outcome
   * - Two vector accesses to one address
     - Program order, whatever order AXI returns data in. A load sees the data of the youngest older
       store to each byte, and a store never changes the data of an older load. Two stores leave the
       younger one's data.
   * - Vector store, then scalar load of the same bytes
     - The core waits for ``o_idle`` before the load. Without that wait the order is free.
   * - Vector load or store, then scalar store to the same bytes
     - The core waits for ``o_idle`` before the store. Without that wait the order is free.
   * - Scalar store, then vector access to the same bytes
     - The core makes the store visible before sending the vector instruction.
   * - CSR write and older instructions
     - The write waits for every older response. Older instructions see the old value (rounding mode,
       trap enables, regions), younger ones the new value.
   * - Read or write of ``vxsat`` or ``vcsr`` and older saturating instructions
     - The access waits for every older instruction to complete. A read returns every older saturation,
       and a write of 0 after a saturating instruction leaves 0.
   * - Read of ``vl``, ``vtype`` or ``vstart`` after a fault-only-first load
     - Returns the trimmed vl, because decode waits for the load's response.
   * - Release of a superseded register and a rollback
     - No visible effect. After a trap every register holds the value of its youngest writer that was
       not discarded, with T's partial result in T's destination.
   * - Release of a superseded register and an older instruction that still reads or writes it
     - No visible effect. The register is reused only after every instruction up to its superseder
       has made its last read and its own writer has written it. A long reader (a divide or
       ``vrgather`` at LMUL 8) can therefore hold younger instructions at rename until its last read.
   * - Trap and younger instructions
     - The younger ones are discarded with no response and no effect, except bus errors of their reads.
   * - Store and a younger instruction that writes the store's data register
     - The store writes the older value. Its response can come before it reads the data, but the
       register it reads is kept until the store has read it.
   * - Trap of a store and its own writes
     - Writes of the elements below the fault may reach AXI after the trap response. ``o_idle`` stays low
       until their B responses arrive.
   * - Issue port during a trap response
     - ``o_issue_ready`` is low from the trap response through cycle t+1. The core withdraws its offer in
       t+1 and offers the handler from t+2, which is accepted by t+8.
   * - ``o_idle`` and an instruction accepted in the same cycle
     - ``o_idle`` does not reflect it.
   * - Reset while instructions or AXI transactions are in flight
     - Everything is abandoned without a response. The AXI slave is reset with the unit.
   * - Bus error on a load that is later discarded
     - Captured in ``scpbuserr`` as any other error.
   * - Bus error and a clearing write of ``scpbuserr`` in one cycle
     - The error is captured after the clear, so ``scpbuserr`` ends with ERR set.
   * - R and B errors in one cycle, ERR clear
     - The R error is captured.
   * - A response held by ``i_resp_ready`` and new instructions
     - Instructions are accepted until the issue queue or the window is full. The response bound starts
       again when the held response is taken.

Performance
-----------

These targets are measured by the top-level tests on the register-file write bus and at the ports.

.. list-table::
   :header-rows: 1

   * - Target
     - Value
   * - Dependent ALU instruction, first EG written after the producer's first EG
     - at most 3 cycles
   * - ``scp.vrq``, first EG written after the feeding ``scp.vqdot``'s first EG
     - at most 9 cycles
   * - 1x1 convolution loop, 64 channels, LMUL 4, AXI read latency 40 cycles, trap enables clear,
       over 8 pixels from the first instruction accepted to the last B response
     - at least 85% of 32 MACs per cycle (the figure with both trap enables set is reported beside it)
   * - Response after the reference event
     - at most 12 cycles
   * - First handler instruction after a trap response taken in cycle t
     - accepted by t+8

The multiply unit writes one destination EG per cycle at SEW 8 and for ``scp.vqdot*``, one per two
cycles at SEW 16 and one per four cycles at SEW 32, including the widening forms (counted at their
source SEW), with consecutive multiply instructions following each other without a gap. A multiply
source read in cycle c is written to the destination no earlier than c+3.

Scalar instructions in vector loops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The core retires a scalar instruction only after every older vector instruction has received its
response, and it sends no younger instruction before then. Since responses leave in order, the scalar
instruction waits for the latest of them. An instruction that cannot trap and returns no scalar result
is answered without waiting for its execution, and a load or store whose range lies inside one
permitting region is answered once its address check has passed, without waiting for memory. Apart
from the instructions that return a scalar result, two are answered only after their last EG is
written:

* ``scp.vrq`` with ``scptrap.RQSAT`` set, and
* ``scp.vqdot*`` with ``scptrap.DOTOVF`` set, unless the unit can show that its accumulator cannot
  overflow (see `Dot product`_).

A scalar instruction that the core reaches while one of these is still running costs a pipeline drain.
The instructions in flight finish, nothing new is sent, and the next vector instruction starts from an
empty unit. A pointer increment or branch placed right behind the requantize and store of each pixel
drains the pipeline once per pixel.

Firmware avoids the drain by placing every scalar instruction (pointer increments, loop counters,
branches and the scalar operands of ``.vx`` forms) where the late-answered instructions ahead of it have
already been answered. The requantize and store of a loop over pixels are software-pipelined for this.
The ``scp.vrq`` and store of pixel p are issued inside the iteration of pixel p + 1, after its first dot
products, and the accumulators of consecutive pixels are kept in two register groups. The pointer
increment of the store then goes with the next scalar operands of pixel p + 1, several dot products
later, by which time the requantize has written its last EG.

Permutation and mask rates
~~~~~~~~~~~~~~~~~~~~~~~~~~

The permutation and mask units each work on one instruction at a time and take the next one a cycle
after they have issued the last step of the previous one. Within an instruction the rates below hold when
every source EG is ready and no register-file port is lost to an older instruction. E is the number of
elements in an EG (256 / SEW), G the number of destination EGs (four per destination register, and four
for fractional LMUL), B the number of EGs that hold body elements (vl / E rounded up) and S the number of
source EGs that a gather sweeps (VLMAX / E, at least 1).

.. list-table::
   :header-rows: 1

   * - Instructions
     - Rate
   * - ``vslideup``, ``vslidedown``, ``vslide1up``, ``vslide1down``, ``vrgather.vx``, ``vrgather.vi``
     - One destination EG per cycle, G cycles
   * - ``vrgather.vv``, ``vrgatherei16.vv``
     - S cycles for each destination EG that holds a body element (S + 1 for ``vrgatherei16.vv`` at
       SEW 8, which reads two index EGs), one cycle for every other destination EG
   * - ``vcompress.vm``
     - One source EG per cycle over B EGs, then the destination EGs that the packed elements have not
       filled at one per cycle, after a pause of about four cycles
   * - Reductions, ``vwredsumu``, ``vwredsum``
     - Destination EGs 1 to 3 in three cycles, then one source EG per cycle over B EGs. EG 0 is written
       about eight cycles after the last source EG is read.
   * - ``vmv.s.x``
     - Four cycles, EGs 1 to 3 and then EG 0
   * - Mask-register logical instructions, ``vmsbf.m``, ``vmsif.m``, ``vmsof.m``
     - Four cycles
   * - ``vcpop.m``, ``vfirst.m``
     - One mask EG per cycle, vl / 256 rounded up
   * - ``viota.m``, ``vid.v``
     - One destination EG per cycle, G cycles
