module scp_perm_plan
  import scp_pkg::*;
  import scp_perm_pkg::*;
  import scp_unit_pkg::*;
(
    // each kind of step reads its own subset of the instruction
    /* verilator lint_off UNUSEDSIGNAL */
    input  perm_inst_t                     i_inst,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           i_scalar_index,
    input  phase_e                         i_phase,
    input  eg_count_t                      i_dest,
    input  eg_count_t                      i_sweep,
    output perm_step_t                     o_step,
    output logic       [NRP-1:0]           o_need,
    output preg_t      [NRP-1:0]           o_preg,
    output logic       [NRP-1:0][EG_W-1:0] o_eg,
    output phase_e                         o_phase,
    output eg_count_t                      o_dest,
    output eg_count_t                      o_sweep
);

  always_comb begin
    logic [GEG_W-1:0] d;
    logic [GEG_W-1:0] s;
    logic [2:0] elog2;
    logic [1:0] blog2;
    logic body;
    eg_offset_t low;
    eg_offset_t high;
    logic [GEG_W-1:0] index_eg;
    logic [GEG_W-1:0] second_index_eg;
    logic [GEG_W-1:0] gather_eg;

    d = GEG_W'(i_dest);
    s = GEG_W'(i_sweep);
    elog2 = elems_log2(i_inst.sew);
    blog2 = byte_log2(i_inst.sew);
    body = i_dest < i_inst.body_egs;
    low = '0;
    high = '0;
    gather_eg = '0;
    index_eg = d;
    second_index_eg = d;

    o_need = '0;
    o_preg[PORT_SRC] = i_inst.pvs2[s[GEG_W-1:EG_W]];
    o_eg[PORT_SRC] = s[EG_W-1:0];
    o_preg[PORT_AUX] = i_inst.pvs1[0];
    o_eg[PORT_AUX] = '0;
    o_preg[PORT_OLD] = i_inst.pvd_old[d[GEG_W-1:EG_W]];
    o_eg[PORT_OLD] = d[EG_W-1:0];
    o_preg[PORT_V0] = i_inst.pv0;
    o_eg[PORT_V0] = mask_eg(d, i_inst.sew);

    o_step = '0;
    o_step.op = i_inst.op;
    o_step.sew = i_inst.sew;
    o_step.eew_vd = i_inst.eew_vd;
    o_step.policy_eew = i_inst.eew_vd;
    o_step.policy_eg = d;
    o_step.policy_evl = i_inst.evl;
    o_step.policy_vstart = i_inst.vstart;
    o_step.policy_vm = i_inst.vm;
    o_step.vta = i_inst.vta;
    o_step.vma = i_inst.vma;
    o_step.dest = d;
    o_step.src = s;
    o_step.limit = i_inst.slide_limit;
    o_step.scalar = i_inst.scalar;
    o_step.vlmax = i_inst.vlmax;
    o_step.pvd = i_inst.pvd;
    o_step.sweep_first = i_sweep == '0;
    o_step.sweep_last = i_sweep == i_inst.body_egs - 1'b1;

    o_phase = i_phase;
    o_dest = i_dest;
    o_sweep = i_sweep;

    case (i_phase)
      // reduction and vmv.s.x tail egs, written before eg 0
      PHASE_TAIL: begin
        o_step.kind = KIND_TAIL;
        o_step.policy_evl = vlen_t'(1);
        o_step.policy_vm = 1'b1;
        if (is_reduction(i_inst.op)) o_step.policy_vstart = '0;
        o_step.write = 1'b1;
        o_need[PORT_OLD] = i_inst.rd_vd;
        o_dest = i_dest + 1'b1;
        if (i_dest == eg_count_t'(EG_PER_REG - 1)) begin
          o_phase = is_reduction(i_inst.op) ? PHASE_SRC : PHASE_HEAD;
          o_dest  = '0;
        end
      end

      // one source eg per step
      PHASE_SRC: begin
        o_step.policy_eew = i_inst.sew;
        o_step.policy_eg = s;
        o_step.policy_vstart = '0;
        o_eg[PORT_V0] = mask_eg(s, i_inst.sew);
        o_need[PORT_SRC] = 1'b1;
        if (is_reduction(i_inst.op)) begin
          o_step.kind = KIND_RSRC;
          o_need[PORT_AUX] = i_sweep == '0;
          o_need[PORT_V0] = !i_inst.vm;
        end else begin
          o_step.kind = KIND_CSRC;
          o_step.policy_vm = 1'b1;
          o_step.limit = i_inst.evl - (vlen_t'(s) << elog2);
          o_eg[PORT_AUX] = mask_eg(s, i_inst.sew);
          o_need[PORT_AUX] = 1'b1;
        end
        o_sweep = i_sweep + 1'b1;
        if (o_step.sweep_last) begin
          o_phase = is_reduction(i_inst.op) ? PHASE_HEAD : PHASE_WAIT;
          o_sweep = '0;
        end
      end

      // eg 0 of a reduction or vmv.s.x
      PHASE_HEAD: begin
        o_step.kind = i_inst.op == PERM_MVSX ? KIND_MVSX : KIND_RHEAD;
        o_step.policy_evl = vlen_t'(1);
        o_step.policy_vm = 1'b1;
        if (is_reduction(i_inst.op)) o_step.policy_vstart = '0;
        o_step.write = 1'b1;
        o_step.last = 1'b1;
        o_need[PORT_OLD] = i_inst.rd_vd;
      end

      // destination egs in order
      default: begin
        o_step.write = 1'b1;
        o_step.last = i_dest == i_inst.dest_egs - 1'b1;
        o_need[PORT_OLD] = i_inst.rd_vd;
        o_need[PORT_V0] = body && !i_inst.vm;
        o_dest = i_dest + 1'b1;

        if (is_slide(i_inst.op)) begin
          o_step.kind = KIND_SLIDE;
          o_step.policy_vstart = i_inst.slide_start;
          if (is_up(i_inst.op)) begin
            high = eg_offset_t'(d) - eg_offset_t'(i_inst.eg_shift);
            low = high - eg_offset_t'(1);
            o_step.byte_shift = 6'(DLEN_B) - 6'({i_inst.elem_shift, 2'b00} >> (2'd2 - blog2));
          end else begin
            low = eg_offset_t'(d) + eg_offset_t'(i_inst.eg_shift);
            high = low + eg_offset_t'(1);
            o_step.byte_shift = 6'({i_inst.elem_shift, 2'b00} >> (2'd2 - blog2));
          end
          o_step.low_valid = body && !i_inst.beyond &&
              low >= 0 && low < eg_offset_t'(i_inst.src_egs);
          o_step.high_valid = body && !i_inst.beyond &&
              high >= 0 && high < eg_offset_t'(i_inst.src_egs);
          o_need[PORT_SRC] = o_step.low_valid;
          o_need[PORT_AUX] = o_step.high_valid;
          o_preg[PORT_SRC] = i_inst.pvs2[low[GEG_W-1:EG_W]];
          o_eg[PORT_SRC] = low[EG_W-1:0];
          o_preg[PORT_AUX] = i_inst.pvs2[high[GEG_W-1:EG_W]];
          o_eg[PORT_AUX] = high[EG_W-1:0];
          o_step.insert = is_slide1(i_inst.op) && (i_inst.insert_at >> elog2) == vlen_t'(d);
          o_step.insert_elem = elem_idx_t'(i_inst.insert_at & ((vlen_t'(1) << elog2) - 1'b1));
        end else if (i_inst.op == PERM_COMPRESS) begin
          o_step.kind = KIND_CDEST;
          o_need[PORT_V0] = 1'b0;
        end else if (i_scalar_index) begin
          o_step.kind = KIND_SPLAT;
          gather_eg = GEG_W'(i_inst.scalar >> elog2);
          o_step.low_valid = body && !i_inst.beyond;
          o_need[PORT_SRC] = o_step.low_valid;
          o_preg[PORT_SRC] = i_inst.pvs2[gather_eg[GEG_W-1:EG_W]];
          o_eg[PORT_SRC] = gather_eg[EG_W-1:0];
        end else if (body && i_sweep < i_inst.sweep_egs) begin
          // one source eg per step against the indices of destination eg d
          o_step.kind = KIND_SWEEP;
          o_step.write = 1'b0;
          o_step.last = 1'b0;
          o_need = '0;
          o_need[PORT_SRC] = 1'b1;
          o_need[PORT_AUX] = 1'b1;
          if (i_inst.op == PERM_RGATHEREI16) begin
            case (i_inst.sew)
              SEW8: begin
                index_eg = {d[GEG_W-2:0], 1'b0};
                second_index_eg = {d[GEG_W-2:0], 1'b1};
                o_need[PORT_OLD] = 1'b1;
              end
              SEW32: begin
                index_eg = {1'b0, d[GEG_W-1:1]};
                o_step.index_half = d[0];
              end
              default: ;
            endcase
          end
          o_preg[PORT_AUX] = i_inst.pvs1[index_eg[GEG_W-1:EG_W]];
          o_eg[PORT_AUX] = index_eg[EG_W-1:0];
          o_preg[PORT_OLD] = i_inst.pvs1[second_index_eg[GEG_W-1:EG_W]];
          o_eg[PORT_OLD] = second_index_eg[EG_W-1:0];
          o_dest = i_dest;
          o_sweep = i_sweep + 1'b1;

          // the last sweep also writes, except where the second index eg takes the old-value port
          if (i_sweep == i_inst.sweep_egs - 1'b1 &&
              !(i_inst.op == PERM_RGATHEREI16 && i_inst.sew == SEW8)) begin
            o_step.write = 1'b1;
            o_step.last = i_dest == i_inst.dest_egs - 1'b1;
            o_need[PORT_OLD] = i_inst.rd_vd;
            o_need[PORT_V0] = !i_inst.vm;
            o_preg[PORT_OLD] = i_inst.pvd_old[d[GEG_W-1:EG_W]];
            o_eg[PORT_OLD] = d[EG_W-1:0];
            o_dest = i_dest + 1'b1;
            o_sweep = '0;
          end
        end else begin
          o_step.kind = KIND_GWRITE;
          o_sweep = '0;
        end
      end
    endcase
  end

endmodule
