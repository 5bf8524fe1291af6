Scarp-VPU interface specification
=================================

``scp_vpu`` is a RISC-V vector coprocessor. It executes the integer instructions of the RISC-V "V"
Vector Extension, version 1.0, at element widths (SEW) of 8, 16 and 32 bits, and two custom instructions,
a four-way int8 dot product and a fused requantize. A scalar core sends it committed vector instructions
with their scalar operands over the issue port, and memory is reached through one AXI4 master. Section
numbers refer to *The RISC-V "V" Vector Extension, Version 1.0* (the vector specification).

.. table:: Machine parameters

   ===========================  =====================================================================
   Parameter                    Value
   ===========================  =====================================================================
   VLEN                         1024 bits
   ELEN                         32 bits
   Element group (EG)           256 bits. EG k of a register (k = 0 to 3) is its bytes 32k to 32k+31.
   Vector registers             32 (v0 to v31)
   XLEN of the scalar operands  32 bits
   Physical address             32 bits
   ===========================  =====================================================================

Ports
-----

Every port is synchronous to the rising edge of ``i_clk``. No output valid depends combinationally on
the matching ready input.

=================  ===  =====  ===========================================================
Port               Dir  Width  Meaning
=================  ===  =====  ===========================================================
``i_clk``          in   1      Clock
``i_rst_n``        in   1      Synchronous reset, active low
``i_issue_valid``  in   1      An instruction is offered
``o_issue_ready``  out  1      The unit accepts the offered instruction
``i_issue_insn``   in   32     Instruction word
``i_issue_opa``    in   32     First scalar operand (see `Instruction classes`_)
``i_issue_opb``    in   32     Second scalar operand
``o_resp_valid``   out  1      A response is presented
``i_resp_ready``   in   1      The core takes the response
``o_resp_trap``    out  1      The response is a trap
``o_resp_cause``   out  5      Trap cause
``o_resp_data``    out  32     Scalar result or tval
``o_axi_arvalid``  out  1      AXI4 read address channel
``i_axi_arready``  in   1
``o_axi_arid``     out  4
``o_axi_araddr``   out  32
``o_axi_arlen``    out  8
``o_axi_arsize``   out  3
``o_axi_arburst``  out  2
``i_axi_rvalid``   in   1      AXI4 read data channel
``o_axi_rready``   out  1
``i_axi_rid``      in   4
``i_axi_rdata``    in   256
``i_axi_rresp``    in   2
``i_axi_rlast``    in   1
``o_axi_awvalid``  out  1      AXI4 write address channel
``i_axi_awready``  in   1
``o_axi_awid``     out  4
``o_axi_awaddr``   out  32
``o_axi_awlen``    out  8
``o_axi_awsize``   out  3
``o_axi_awburst``  out  2
``o_axi_wvalid``   out  1      AXI4 write data channel
``i_axi_wready``   in   1
``o_axi_wdata``    out  256
``o_axi_wstrb``    out  32
``o_axi_wlast``    out  1
``i_axi_bvalid``   in   1      AXI4 write response channel
``o_axi_bready``   out  1
``i_axi_bid``      in   4
``i_axi_bresp``    in   2
``o_irq_buserr``   out  1      High while ``scpbuserr.ERR`` is set
``o_idle``         out  1      The unit is idle (see `Scalar and vector memory`_)
=================  ===  =====  ===========================================================

The AXI lock, cache, protection and QoS signals are not ports. The system ties them to normal,
non-exclusive, unprivileged data accesses.

Handshake rules
~~~~~~~~~~~~~~~

* Once ``i_issue_valid`` is high, it stays high with the word and operands unchanged until the
  instruction is accepted. The only exception is the withdrawal after a trap (see `Trap responses`_).
* Once ``o_resp_valid`` is high, it stays high with ``o_resp_trap``, ``o_resp_cause`` and
  ``o_resp_data`` unchanged until the response is taken. At most one response is taken per cycle.
* ``i_resp_ready`` may be held low for any time, but it must not wait for ``o_issue_ready``, because a
  full unit can only drain by sending responses.
* The AXI channels follow the AMBA AXI4 protocol. ``o_axi_rready`` and ``o_axi_bready`` are high in every
  cycle outside reset.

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
     - unused, the immediate is taken from the word
     - unused

Responses
~~~~~~~~~

Every accepted instruction receives exactly one response, in the order of acceptance, except the
instructions discarded by a trap, which receive none. A clear response has ``o_resp_trap`` low,
``o_resp_cause`` 0 and the ``o_resp_data`` given below, which is 0 for every other instruction. A
response is decided when it enters the response queue of the unit, which may be before the core takes
it.

.. table:: Scalar results

   =====================================  ==========================================================
   Instruction                            ``o_resp_data``
   =====================================  ==========================================================
   ``vsetvli``, ``vsetivli``, ``vsetvl``  The new vl
   CSR instruction                        The value of the CSR before the instruction
   ``vmv.x.s``                            Element 0 of vs2, sign-extended from SEW to 32 bits
   ``vcpop.m``                            The number of active set mask bits
   ``vfirst.m``                           The index of the first active set mask bit, or 0xFFFF_FFFF
   =====================================  ==========================================================

The core retires a scalar instruction only after every older vector instruction has received its
response, and it sends no younger instruction until then. Vector instructions are sent without waiting
for the responses of older ones.

Timing bounds
~~~~~~~~~~~~~

``o_resp_valid`` for an instruction rises at most 12 cycles after the later of its reference event and
the taking of the previous response. The reference event is:

.. list-table::
   :header-rows: 1

   * - Instruction
     - Reference event
   * - With a vector destination
     - The write of its last destination EG
   * - Trapping at an element
     - The write of the EG that holds the first offending element
   * - With vector sources and no vector destination
     - The read of its last vector source EG, or the write of that EG where the unit takes it from the
       write bus
   * - Store trapping at an element
     - The read of its last vector source EG, or its acceptance if it reads none
   * - With neither (CSR access, ``vset{i}vl{i}``)
     - Its acceptance
   * - Illegal instruction
     - Its acceptance
   * - Updating no element (vl = 0, or vstart at or past vl)
     - Its acceptance
   * - Read or write of ``vxsat`` or ``vcsr``
     - The later of its acceptance and the last register-file write or read of every older instruction

EG writes are observed on the register-file write bus (``vrf_wbus``), and source reads as the granted
read requests of the units (``vrf_rreq`` with ``vrf_rgnt``), both of which the top-level testbench
probes. ``vset{i}vl{i}``, CSR accesses, instructions that update no element and illegal instructions
are answered without waiting for room in the instruction window, so their bound holds behind a full
window.

Outside a trap, ``o_issue_ready`` may be low for any number of cycles while the issue queue or the
instruction window is full. Every accepted instruction is answered or discarded by a trap, provided that
the core takes responses and the AXI slave answers every transaction.

Scalar and vector memory
~~~~~~~~~~~~~~~~~~~~~~~~

The unit does not see scalar memory accesses, so the core orders them against vector accesses by the
rules under `Ordering and collisions`_. The testbench core waits for ``o_idle`` before every scalar
memory access.

``o_idle`` is high in a cycle when every instruction accepted in an earlier cycle has been answered or
discarded and has finished every register write, and no AXI transaction is outstanding. An instruction
accepted in the same cycle is not reflected, so the core reads ``o_idle`` only after it has stopped
issuing.

Instruction set
---------------

Encodings and semantics of the standard instructions are those of the vector specification. Every
integer operand form (``.vv``, ``.vx``, ``.vi``, ``.wv``, ``.wx``, ``.wi``, ``.vf2``, ``.vf4``, ``.vvm``,
``.vxm``, ``.vim``, ``.vs``, ``.vm``, ``.mm``, ``.m``) that the vector specification lists for the
instructions below is supported. No floating-point instruction is supported.

Supported standard instructions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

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

The unit supports SEW 8, 16 and 32 and LMUL 1/4, 1/2, 1, 2, 4 and 8. ``vset{i}vl{i}`` sets
``vtype.vill`` and clears every other vtype bit and vl when the requested vtype has any of:

* vsew of 3 or more (SEW 64 and the reserved values),
* vlmul 100 (reserved) or 101 (LMUL 1/8),
* vlmul 110 (LMUL 1/4) with SEW 16 or 32, or vlmul 111 (LMUL 1/2) with SEW 32,
* a reserved bit or the vill bit set (bits 31 to 8 of x[rs2] for ``vsetvl``, zimm bits 10 to 8 for
  ``vsetvli``, zimm bits 9 and 8 for ``vsetivli``).

Otherwise VLMAX = LMUL x 1024 / SEW and the new vl is:

===================================  ========  =======================================================
rs1 field (``vsetvli``, ``vsetvl``)  rd field  New vl
===================================  ========  =======================================================
not x0                               any       min(AVL, VLMAX), AVL being x[rs1] as an unsigned number
x0                                   not x0    VLMAX
x0                                   x0        min(old vl, VLMAX)
===================================  ========  =======================================================

``vsetivli`` takes AVL from the 5-bit immediate in bits 19 to 15 and follows the first row.

Element policy
~~~~~~~~~~~~~~

Body, prestart, tail, active and inactive elements are those of section 5.4.

===========================================================  =============
Destination element                                          Value written
===========================================================  =============
Active                                                       The result
Inactive, ``vma`` = 1                                        All ones
Inactive, ``vma`` = 0                                        Old value
Tail, ``vta`` = 1, and every tail bit of a mask destination  All ones
Tail, ``vta`` = 0, destination not a mask                    Old value
Prestart (below vstart)                                      Old value
===========================================================  =============

The tail runs to the end of the destination register group, or to the end of the register for
fractional LMUL or EMUL. An instruction with vl = 0, or with vstart at or past vl, writes nothing. The
exceptions are ``vmv.x.s``, which returns element 0 even then, and the whole-register moves, loads and
stores, which use the element count given under `Loads and stores`_.

vstart
~~~~~~

Every vector instruction that is neither discarded nor trapping leaves vstart at 0, ``vset{i}vl{i}``
included. CSR instructions change vstart only by writing it. A store does not write the elements below
vstart, and ``vmv.s.x`` leaves the elements below vstart unchanged. Arithmetic instructions accept any
vstart, except those of legality check 7.

Loads and stores
~~~~~~~~~~~~~~~~

Misalignment, region checks and tval use these element counts and widths, with EEW the width encoded in
the instruction:

=====================================================  ==============  ===========================
Access                                                 Element count   Element width
=====================================================  ==============  ===========================
Unit-stride, fault-only-first                          vl              EEW
Strided, segment (counted in segments of nf elements)  vl              EEW
Indexed, indexed segment                               vl              SEW (the index has the EEW)
``vlm.v``, ``vsm.v``                                   ceil(vl / 8)    8 bits
``vl{n}re{eew}.v``                                     n x 1024 / EEW  EEW
``vs{n}r.v``                                           n x 128         8 bits
=====================================================  ==============  ===========================

Element i of a strided access is at base + i x x[rs2], with the stride signed. Element i of an indexed
access is at base + index[i], with the index zero-extended from its EEW. Segment i of a unit-stride
segment access is at base + i x nf x EEW/8, and field f of a segment is at f x EEW/8 above the
segment's address. These sums are taken without wrapping.

Whole-register loads and stores and ``vmv{n}r.v`` ignore vl and vtype and work while vill is set. Their
elements are never inactive or tail. ``vmv{n}r.v`` counts vstart in elements of SEW (8 bits while vill
is set). ``vlm.v`` writes the bytes at and past ceil(vl / 8) of its destination as all ones.

An element of a load or store faults when it is active, it is at or past vstart, and either:

* its address is not a multiple of its width in bytes (cause 4 for a load, 6 for a store), or
* its address is below 0 or its last byte is at or above 2^32 (cause 5 for a load, 7 for a store), or
* no single enabled region permits the access for every byte of it (cause 5 for a load, 7 for a store,
  see `Memory regions`_).

Misalignment is checked first, on the address modulo 2^32. The instruction traps at its lowest-indexed
faulting element, with tval the element address modulo 2^32. A trap at element i leaves every active
element below i loaded or stored and no element from i on. A segment is checked whole, every field in
order, before any of it is accessed. For a segment access tval is the address of the first faulting
field and vstart the segment index, and no field of that segment is loaded or stored.

A fault-only-first load traps only when element 0 faults. When element i > 0 is the first to fault, the
load loads the elements below i, sets vl to i, treats the elements from i on as tail elements under
``vta``, leaves vstart at 0 and responds clear. Younger instructions see the new vl.

Loads may read memory speculatively (see `AXI master`_), so memory reached through the unit must have no
read side effects.

Legality checks
~~~~~~~~~~~~~~~

An instruction receives an illegal-instruction trap and changes nothing when any of the following
holds. The checks use the vtype, vl and vstart in force for the instruction in program order.

1. The word is not a supported instruction. This includes LOAD-FP and STORE-FP with a scalar width or
   EEW 64, mew (bit 28) set, the floating-point forms OPFVV and OPFVF, unassigned funct6 values, the
   unit-stride lumop or sumop values other than those of 7.4, 7.7 and 7.9, ``vsetvl`` (bits 31 and 30
   equal to 10) with bits 29 to 25 other than 0, SYSTEM with funct3 000 or 100, and encodings with a
   field that the vector specification reserves (for example ``vmv.v.*`` or ``vid.v`` with vs2 other than
   v0, ``vmv.x.s`` or ``vmv.s.x`` with vm = 0, and ``vcompress.vm`` and the mask-register logical
   instructions with vm = 0).
2. ``vtype.vill`` is set and the instruction depends on vtype. Only ``vset{i}vl{i}``, whole-register
   loads, stores and moves and CSR instructions do not.
3. An effective element width above 32 is needed (a widening or narrowing instruction at SEW 32, a
   ``.w`` operand at SEW 32), a source EEW below 8 is needed (``vzext.vf4`` and ``vsext.vf4`` at SEW 8
   or 16, any ``.vf8``), or an EMUL lies outside 1/8 to 8 (a widening instruction other than a widening
   reduction at LMUL 8, a load or store whose EEW/SEW x LMUL is out of range).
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

Custom instructions
-------------------

The custom instructions use the custom-2 major opcode (0x5B) and require SEW 32 (LMUL 1, 2, 4 or 8).
vm has its standard meaning.

=================================  ===================  ==  =====  =========  =========  ====  =======
Instruction                        31:26                25  24:20  19:15      14:12      11:7  6:0
=================================  ===================  ==  =====  =========  =========  ====  =======
``scp.vqdot.vv vd, vs2, vs1, vm``  000000               vm  vs2    vs1        000        vd    1011011
``scp.vqdot.vx vd, vs2, rs1, vm``  000000               vm  vs2    rs1        100        vd    1011011
``scp.vqdotus.vv`` / ``.vx``       000001               vm  vs2    vs1 / rs1  000 / 100  vd    1011011
``scp.vqdotu.vv`` / ``.vx``        000010               vm  vs2    vs1 / rs1  000 / 100  vd    1011011
``scp.vrq vd, vs2, vs1, rs3, vm``  rs3 (31:27), 0 (26)  vm  vs2    vs1        001        vd    1011011
=================================  ===================  ==  =====  =========  =========  ====  =======

Any other custom-2 word is illegal: funct3 other than 000, 001 and 100, a funct6 other than those above
with funct3 000 or 100, and ``scp.vrq`` with bit 26 set.

Dot product
~~~~~~~~~~~

For every active element i, with byte k of a 32-bit value being its bits 8k+7 to 8k:

.. code-block:: text

   vd[i] = vd[i] + sum over k = 0..3 of a(vs2[i].byte[k]) * b(op.byte[k])

where op is vs1[i] for ``.vv`` and x[rs1] for every i for ``.vx``. The byte types are:

=================  =============  =====================
Instruction        a (vs2 bytes)  b (vs1 or rs1 bytes)
=================  =============  =====================
``scp.vqdot``      signed         signed
``scp.vqdotus``    signed         unsigned
``scp.vqdotu``     unsigned       unsigned
=================  =============  =====================

vd, vs2 and vs1 have EEW 32 and EMUL LMUL and may overlap each other. The sum is taken exactly and vd[i]
is signed in all three forms. An element overflows when the exact sum lies outside -2^31 to 2^31-1. With
``scptrap.DOTOVF`` clear the result wraps to 32 bits and vxsat is not set. With it
set, the instruction traps with cause 25 and tval 0 at its first overflowing active element. Inactive,
prestart and tail elements never overflow. A dot product whose accumulator the unit can show to be too
small to overflow may respond before its last EG is written, with the response and results it would
have had otherwise.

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

The register groups must meet these rules, and the instruction is illegal otherwise:

* vs2 and vs1 are multiples of LMUL, and vs1 + 2 x LMUL <= 32.
* vd is a multiple of EMUL when EMUL is 2 (LMUL 8).
* vd overlaps neither the vs1 group nor the shift group.
* vd overlaps the vs2 group only when vd equals vs2.

CSRs
----

The CSRs are accessed with the standard CSR instructions. W below is the value that an instruction
writes, formed from the old value by the rules of the Zicsr extension. Bits that read 0 ignore writes.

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

* vl and vtype change only through ``vset{i}vl{i}``, a fault-only-first load that trims vl, and the
  restore of the trapping instruction's values on a trap.
* A write to ``scpbuserr`` with W[0] = 1 clears the whole register. A write with W[0] = 0 has no
  effect. ``scpbusaddr`` keeps its value until the next error is captured.
* ``vxsat`` is set when an instruction that saturated (with ``scptrap.RQSAT`` clear for ``scp.vrq``) has
  both completed and had its response decided. A discarded instruction does not set it.

The order of CSR accesses against other instructions is given under `Ordering and collisions`_.

Memory regions
--------------

Eight regions decide which active elements the unit may access. Region i permits a read of the byte at
address a when ``scprperm{i}.R`` is set and ``scprbase{i}`` <= a <= ``scprlimit{i}`` | 0x1F, and a write
when ``scprperm{i}.W`` is set and the same range holds. A region whose base lies above its limit permits
nothing. A read may include beats outside every region that hold only inactive elements.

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
       (AxLEN 0 to 7)
   * - Strided, indexed and segment loads and stores
     - One single transfer per active body element below the fault (AxLEN 0), AxSIZE the element size
       and AxADDR the element address

A load reads only beats that hold a byte of one of its body elements, and never a beat at or past the one
that holds its first faulting element. Reads may include inactive elements, which are discarded, and
loads may read before older instructions have received their responses. A segment load reads its
elements field by field, so its reads are not in element order. A strided, indexed or segment store
writes its elements in element order, segment by segment, field 0 first.

A store sends nothing on AW or W until the response of every older instruction that can trap has been
decided.
``o_axi_wstrb`` is set for exactly the bytes of active body elements below the fault, so a beat inside a
burst can carry no strobe at all. The data on unstrobed byte lanes is unspecified.

IDs and outstanding transactions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Channel
     - Rule
   * - AR
     - At most 16 read bursts outstanding, no two of them with the same ARID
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

An RRESP or BRESP of SLVERR or DECERR is a bus error, not a trap, and the read data of an erroring beat
is used as received. When ``scpbuserr.ERR`` is clear, the error is captured: ERR is set, WRITE is 0 for
R and 1 for B, RESP takes the response code, and ``scpbusaddr`` takes the address of the beat (ARADDR +
32 x beat number, for a single transfer ARADDR) for R, or AWADDR for B. The capture is made at the
second rising edge after the R or B handshake, and ``o_irq_buserr`` rises at that edge. Later errors
are not recorded until software clears ERR. Bus errors are imprecise, and a store's B error can arrive
long after the store's response.

A CSR instruction reads ``scpbuserr`` and ``scpbusaddr`` at the edge at which it leaves the issue queue,
which is at least one edge after its acceptance and at least one edge before its response is decided.
It therefore returns every error handshaken two or more edges before its acceptance and no error
handshaken later than four edges before its response is decided.

Performance
-----------

These targets are measured by the top-level tests on ``vrf_wbus`` and at the ports.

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

The convolution loop sets SEW 32, LMUL 4 and vl 128 (the output channels). For each pixel it clears the
accumulators with ``vmv.v.i``, runs one ``scp.vqdotus.vx`` for each of the 16 quads of input channels,
with the quad's four activations in rs1 and its weights in vs2, and ends with ``scp.vrq`` and
``vse8.v``, which can be issued inside the next pixel (see `Scalar instructions in vector loops`_). The
weights of quad q are loaded with ``vle32.v`` into the LMUL 4 group q mod 4 of four that rotate, three
dot products ahead of the dot product that uses them and across the pixel boundary. The figure depends
on this lead.

The multiply unit writes one destination EG per cycle at SEW 8 and for ``scp.vqdot*``, one per two
cycles at SEW 16 and one per four cycles at SEW 32, including the widening forms (counted at their
source SEW), with consecutive multiply instructions following each other without a gap. A multiply
source read in cycle c is written to the destination no earlier than c+3.

Scalar instructions in vector loops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An instruction that cannot trap and returns no scalar result is answered without waiting for its
execution, and a load or store whose range lies inside one permitting region is answered once its
address check has passed, without waiting for memory. The check is made once the access has its window
entry and registers, which can wait for older loads to release them, so behind a load whose reads the
memory holds, younger loads inside one region are answered only when those reads return. Apart from
the instructions that return a scalar result, two are answered only after their last EG is written:

* ``scp.vrq`` with ``scptrap.RQSAT`` set, and
* ``scp.vqdot*`` with ``scptrap.DOTOVF`` set, unless the unit can show that its accumulator cannot
  overflow (see `Dot product`_).

A scalar instruction that the core reaches while one of these is still running costs a pipeline drain,
because the core holds it until every older response has arrived. The instructions in flight finish,
nothing new is sent, and the next vector instruction starts from an empty unit.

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

Traps
-----

=====  ====================================================  ================  ==================
Cause  Event                                                 tval              vstart after trap
=====  ====================================================  ================  ==================
2      Illegal instruction                                   Instruction word  Unchanged
4      Load element misaligned                               Element address   Element index
5      Load element access fault                             Element address   Element index
6      Store element misaligned                              Element address   Element index
7      Store element access fault                            Element address   Element index
24     ``scp.vrq`` saturation with ``scptrap.RQSAT`` set     0                 Element index
25     ``scp.vqdot*`` overflow with ``scptrap.DOTOVF`` set   0                 Element index
=====  ====================================================  ================  ==================

The element index is that of the first offending element. After a trap of instruction T:

* vtype and vl are those in force for T.
* T's destination holds the new values of its active elements below vstart and the old values from
  vstart on. Inactive elements below vstart follow ``vma``, and prestart and tail elements keep their old
  values.
* Every younger instruction is discarded. It changes no vector register, CSR, vl, vtype, vstart or vxsat
  and sends no write to AXI. The only trace it can leave is a bus error of one of its reads.
* When several instructions would trap, only the oldest does.

Trap responses
~~~~~~~~~~~~~~

A trap response has ``o_resp_trap`` high, the cause in ``o_resp_cause`` and tval in ``o_resp_data``. Let t
be the cycle in which the response of T is taken.

* ``o_issue_ready`` is low from the cycle in which ``o_resp_valid`` rises with ``o_resp_trap`` high, or
  earlier, through cycle t+1. The instructions discarded without a response are therefore exactly
  those accepted after T and before ``o_resp_valid`` rose for T. For an illegal instruction
  ``o_issue_ready`` falls once T is decoded, which can be long before the older instructions have been
  answered.
* In cycle t+1 the core must drop ``i_issue_valid``, withdrawing any instruction it was offering. The
  withdrawn instruction was younger than T, and the core re-sends it, if at all, after the trap handler.
* The first instruction of the trap handler, offered from cycle t+2 on, is accepted no later than cycle
  t+8, however many instructions were in flight.

Reset
-----

The unit is reset by holding ``i_rst_n`` low at one or more rising edges of ``i_clk``. While ``i_rst_n``
is low, ``o_issue_ready``, ``o_resp_valid``, ``o_axi_arvalid``, ``o_axi_awvalid``, ``o_axi_wvalid``,
``o_axi_rready`` and ``o_axi_bready`` are held low combinationally, so no transfer completes on any port
at an edge where reset is sampled. After the first such edge, ``o_idle`` is high, ``o_irq_buserr`` is
low and ``o_resp_trap``, ``o_resp_cause`` and ``o_resp_data`` are 0. The AXI ID, address, control, data
and strobe outputs are not reset and are unspecified while their valid is low. The CSRs take their reset
values. The vector registers are unspecified, so a test must write a register before it compares it,
and a reference model must treat the old value of an unwritten register as unknown wherever it is kept.

Reset abandons every accepted instruction without a response and every AXI transaction in any state.
The AXI interconnect and slave must therefore be reset together with the unit, and no response to a
transaction issued before the reset may arrive after it. The block has one clock domain and one reset
domain, so no part of it can be reset alone.

In the first cycle in which ``i_rst_n`` is high, ``o_issue_ready`` is high, so an instruction offered in
that cycle is accepted at the next edge.

Ordering and collisions
-----------------------

Collisions with a trap or a reset are given under `Traps`_ and `Reset`_.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests that meet
     - Outcome
   * - Two vector accesses to one address
     - Program order, whatever order AXI returns data in. A load sees the data of the youngest older
       store to each byte, and a store never changes the data of an older load. Two stores leave the
       younger one's data.
   * - Vector store, then scalar load that may overlap it
     - The core holds the load until ``o_idle`` is high. Without that wait the order is free.
   * - Vector load or store, then scalar store that may overlap it
     - The core holds the store until ``o_idle`` is high. Without that wait the order is free.
   * - Scalar store, then vector access that may touch the same bytes
     - The core makes the store visible in memory before it sends the vector instruction.
   * - CSR write and older instructions
     - The write waits until the response of every older instruction has been decided. Older
       instructions use the old value (rounding mode, trap enables, regions) and younger ones the new
       value, and a trap does not undo the write.
   * - Read or write of ``vxsat`` or ``vcsr`` and older saturating instructions
     - The access waits until every older instruction has been answered and every older instruction
       other than a store has made its last register-file write or read. It does not wait for the
       source reads of an older store or for its writes to reach memory. A read returns every older
       saturation, and a write of 0 after a saturating instruction leaves 0.
   * - Read of another CSR and older instructions
     - The value in program order. vl, vtype and vstart read as the older instructions left them,
       including a vl trimmed by a fault-only-first load.
   * - Release of a superseded register and a rollback
     - No visible effect. After a trap every register holds the value of its youngest writer that was
       not discarded, with T's partial result in T's destination.
   * - Release of a superseded register and an older instruction that still reads or writes it
     - No visible effect. The register is reused only after every instruction up to its superseder
       has made its last read and its writer has written it. A long reader (a divide or
       ``vrgather`` at LMUL 8) can therefore hold younger instructions at rename until its last read.
   * - Store and a younger instruction that writes the store's data register
     - The store writes the older value. Its response can come before it reads the data, but the
       register it reads is kept until the store has read it.
   * - Trap of a store and its writes
     - Writes of the elements below the fault may reach AXI after the trap response. ``o_idle`` stays low
       until their B responses arrive.
   * - Bus error and a clearing write of ``scpbuserr`` in one cycle
     - The error is captured after the clear, so ``scpbuserr`` ends with ERR set.
   * - R and B errors in one cycle, ERR clear
     - The R error is captured.
   * - A response held by ``i_resp_ready`` and new instructions
     - Instructions are accepted until the issue queue is full. Decode stops once the four-entry
       response queue of ``scp_issue`` is full and then the window or the four-entry local queue (the
       responses given at decode) fills, or a CSR write, a ``vxsat`` or ``vcsr`` access or an
       instruction behind a fault-only-first load waits for an older response. At least 9 instructions
       are accepted, the one whose response is held included, and at most 29, unless one of them is
       illegal (see `Trap responses`_).
