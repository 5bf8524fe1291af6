module scp_unit_operands
  import scp_pkg::*;
#(
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned ENTRY_W = $clog2(DEPTH),
    parameter bit          SPARE   = 1'b0
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_push,
    input  logic      [         ENTRY_W-1:0]              i_push_entry,
    input  preg_t     [             NRP-1:0]              i_push_preg,
    input  logic      [             NRP-1:0][   EG_W-1:0] i_push_eg,
    input  logic      [             NRP-1:0]              i_push_need,
    input  logic      [           DEPTH-1:0]              i_drop,
    input  logic      [           DEPTH-1:0][ENTRY_W-1:0] i_order,
    input  tag_t      [           DEPTH-1:0]              i_tag,
    input  vrf_wr_t   [           NBANK-1:0]              i_wbus,
    input  logic      [NPHYS*EG_PER_REG-1:0]              i_eg_ready,
    input  logic      [             NRP-1:0]              i_rgnt,
    input  eg_data_t  [             NRP-1:0]              i_rdata,
    output vrf_rreq_t [             NRP-1:0]              o_rreq,
    output logic      [           DEPTH-1:0][    NRP-1:0] o_requesting,
    output logic      [           DEPTH-1:0][    NRP-1:0] o_waiting,
    output logic      [           DEPTH-1:0][    NRP-1:0] o_inflight,
    output logic      [           DEPTH-1:0][    NRP-1:0] o_spare,
    output logic      [           DEPTH-1:0][    NRP-1:0] o_full,
    output eg_data_t  [           DEPTH-1:0][    NRP-1:0] o_data
);

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [$clog2(NRP)-1:0] operand_t;

  localparam int unsigned SPARE_PORT = NRP - 1;

  typedef enum logic [1:0] {
    OPERAND_WAIT,
    OPERAND_REQ,
    OPERAND_INFLIGHT,
    OPERAND_FULL
  } operand_state_e;

  operand_state_e [DEPTH-1:0][NRP-1:0]            state_r;
  operand_state_e [DEPTH-1:0][NRP-1:0]            state_nxt;
  preg_t          [DEPTH-1:0][NRP-1:0]            preg_r;
  preg_t          [DEPTH-1:0][NRP-1:0]            preg_nxt;
  logic           [DEPTH-1:0][NRP-1:0][ EG_W-1:0] eg_r;
  logic           [DEPTH-1:0][NRP-1:0][ EG_W-1:0] eg_nxt;
  logic           [DEPTH-1:0][NRP-1:0][NBANK-1:0] take_bus;
  logic           [DEPTH-1:0][NRP-1:0]            take_read;
  logic           [DEPTH-1:0][NRP-1:0]            take_spare;
  logic           [DEPTH-1:0][NRP-1:0]            spare_r;
  logic           [DEPTH-1:0][NRP-1:0]            spare_nxt;
  logic           [DEPTH-1:0][NRP-1:0]            req_nxt;

  vrf_rreq_t      [  NRP-1:0]                     rreq_r;
  vrf_rreq_t      [  NRP-1:0]                     rreq_nxt;
  entry_t         [  NRP-1:0]                     rreq_entry_r;
  entry_t         [  NRP-1:0]                     rreq_entry_nxt;
  logic                                           rreq_spare_r;
  logic                                           rreq_spare_nxt;
  operand_t                                       spare_operand_r;
  operand_t                                       spare_operand_nxt;

  function automatic logic on_bus(preg_t preg, logic [EG_W-1:0] eg);
    logic [1:0] bank;
    bank = vrf_bank(preg, eg);
    return i_wbus[bank].valid && i_wbus[bank].preg == preg && i_wbus[bank].eg == eg;
  endfunction

  function automatic logic [NBANK-1:0] bank_select(preg_t preg, logic [EG_W-1:0] eg);
    return NBANK'(1) << vrf_bank(preg, eg);
  endfunction

  function automatic logic granted_own(entry_t e, int unsigned p);
    return rreq_r[p].valid && i_rgnt[p] && rreq_entry_r[p] == e &&
        !(p == SPARE_PORT && rreq_spare_r);
  endfunction

  function automatic logic granted_spare(entry_t e, int unsigned p);
    return SPARE && p != SPARE_PORT && rreq_r[SPARE_PORT].valid && i_rgnt[SPARE_PORT] &&
        rreq_spare_r && rreq_entry_r[SPARE_PORT] == e && spare_operand_r == operand_t'(p);
  endfunction

  function automatic logic granted(entry_t e, int unsigned p);
    return granted_own(e, p) || granted_spare(e, p);
  endfunction

  // operand states and captures
  always_comb begin
    state_nxt = state_r;
    preg_nxt  = preg_r;
    eg_nxt    = eg_r;
    take_bus  = '0;
    take_read = '0;
    take_spare = '0;
    spare_nxt = spare_r;

    for (int e = 0; e < DEPTH; e++) begin
      for (int p = 0; p < NRP; p++) begin
        case (state_r[e][p])
          OPERAND_WAIT: begin
            if (on_bus(preg_r[e][p], eg_r[e][p])) begin
              state_nxt[e][p] = OPERAND_FULL;
              take_bus[e][p]  = bank_select(preg_r[e][p], eg_r[e][p]);
            end
          end
          OPERAND_REQ: begin
            if (granted(entry_t'(e), p)) state_nxt[e][p] = OPERAND_INFLIGHT;
            spare_nxt[e][p] = granted_spare(entry_t'(e), p);
          end
          OPERAND_INFLIGHT: begin
            state_nxt[e][p]  = OPERAND_FULL;
            take_read[e][p]  = !spare_r[e][p];
            take_spare[e][p] = spare_r[e][p];
          end
          default: ;
        endcase
        if (i_drop[e]) state_nxt[e][p] = OPERAND_FULL;
      end
    end

    if (i_push) begin
      for (int p = 0; p < NRP; p++) begin
        preg_nxt[i_push_entry][p] = i_push_preg[p];
        eg_nxt[i_push_entry][p]   = i_push_eg[p];
        if (!i_push_need[p]) begin
          state_nxt[i_push_entry][p] = OPERAND_FULL;
        end else if (i_eg_ready[{i_push_preg[p], i_push_eg[p]}]) begin
          state_nxt[i_push_entry][p] = OPERAND_REQ;
        end else if (on_bus(i_push_preg[p], i_push_eg[p])) begin
          state_nxt[i_push_entry][p] = OPERAND_FULL;
          take_bus[i_push_entry][p]  = bank_select(i_push_preg[p], i_push_eg[p]);
          take_read[i_push_entry][p] = 1'b0;
        end else begin
          state_nxt[i_push_entry][p] = OPERAND_WAIT;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {(DEPTH * NRP) {OPERAND_FULL}};
      spare_r <= '0;
    end else begin
      state_r <= state_nxt;
      spare_r <= spare_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    preg_r <= preg_nxt;
    eg_r   <= eg_nxt;
  end

  // operand data, one store per lane
  for (genvar l = 0; l < NLANE; l++) begin : g_lane
    logic [NBANK-1:0][LANE_W-1:0] bus_data;
    logic [NRP-1:0][LANE_W-1:0] read_data;
    logic [DEPTH-1:0][NRP-1:0][LANE_W-1:0] data;

    for (genvar b = 0; b < NBANK; b++) begin : g_bank
      assign bus_data[b] = i_wbus[b].data[LANE_W*l+:LANE_W];
    end
    for (genvar p = 0; p < NRP; p++) begin : g_port
      assign read_data[p] = i_rdata[p][LANE_W*l+:LANE_W];
    end

    scp_unit_store #(
        .DEPTH(DEPTH)
    ) u_store (
        .i_clk       (i_clk),
        .i_bus_data  (bus_data),
        .i_read_data (read_data),
        .i_take_bus  (take_bus),
        .i_take_read (take_read),
        .i_take_spare(take_spare),
        .o_data      (data)
    );

    for (genvar e = 0; e < DEPTH; e++) begin : g_entry
      for (genvar p = 0; p < NRP; p++) begin : g_operand
        assign o_data[e][p][LANE_W*l+:LANE_W] = data[e][p];
      end
    end
  end

  // operands that ask for a read next cycle. a capture never leads to a request, so the write bus
  // is kept out of this cone.
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      for (int p = 0; p < NRP; p++) begin
        req_nxt[e][p] = !i_drop[e] && state_r[e][p] == OPERAND_REQ && !granted(entry_t'(e), p);
        if (i_push && entry_t'(e) == i_push_entry) begin
          req_nxt[e][p] = i_push_need[p] && i_eg_ready[{i_push_preg[p], i_push_eg[p]}];
        end
      end
    end
  end

  // read requests, oldest entry first on each port
  always_comb begin
    for (int p = 0; p < NRP; p++) begin
      rreq_nxt[p] = '0;
      rreq_entry_nxt[p] = '0;
      for (int i = DEPTH - 1; i >= 0; i--) begin
        if (req_nxt[i_order[i]][p]) begin
          rreq_nxt[p].valid = 1'b1;
          rreq_nxt[p].preg = preg_nxt[i_order[i]][p];
          rreq_nxt[p].eg = eg_nxt[i_order[i]][p];
          rreq_nxt[p].tag = i_tag[i_order[i]];
          rreq_entry_nxt[p] = i_order[i];
        end
      end
    end

    rreq_spare_nxt = 1'b0;
    spare_operand_nxt = '0;

    // An idle last port reads for the oldest operand that its own port passed over. A port that
    // loses a bank tie can catch up this way, so that a lag never builds up.
    if (SPARE && !rreq_nxt[SPARE_PORT].valid) begin
      for (int i = DEPTH - 1; i >= 0; i--) begin
        for (int p = SPARE_PORT - 1; p >= 0; p--) begin
          if (req_nxt[i_order[i]][p] && rreq_entry_nxt[p] != i_order[i]) begin
            rreq_nxt[SPARE_PORT].valid = 1'b1;
            rreq_nxt[SPARE_PORT].preg = preg_nxt[i_order[i]][p];
            rreq_nxt[SPARE_PORT].eg = eg_nxt[i_order[i]][p];
            rreq_nxt[SPARE_PORT].tag = i_tag[i_order[i]];
            rreq_entry_nxt[SPARE_PORT] = i_order[i];
            rreq_spare_nxt = 1'b1;
            spare_operand_nxt = operand_t'(p);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rreq_r <= '0;
      rreq_entry_r <= '0;
      rreq_spare_r <= 1'b0;
      spare_operand_r <= '0;
    end else begin
      rreq_r <= rreq_nxt;
      rreq_entry_r <= rreq_entry_nxt;
      rreq_spare_r <= rreq_spare_nxt;
      spare_operand_r <= spare_operand_nxt;
    end
  end

  assign o_rreq = rreq_r;
  assign o_requesting = req_nxt;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      for (int p = 0; p < NRP; p++) begin
        o_waiting[e][p]  = state_r[e][p] == OPERAND_WAIT;
        o_inflight[e][p] = state_r[e][p] == OPERAND_INFLIGHT;
        o_spare[e][p]    = spare_r[e][p];
        o_full[e][p]     = state_r[e][p] == OPERAND_FULL;
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar e = 0; e < DEPTH; e++) begin : g_entry_check
    for (genvar p = 0; p < NRP; p++) begin : g_operand_check
      // a waiting operand whose eg became ready has missed its capture and would never fill
      a_wait_not_ready :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r[e][p] == OPERAND_WAIT |->
          !i_eg_ready[{
        preg_r[e][p], eg_r[e][p]
      }]);
      a_request_state :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) req_nxt[e][p] ==
          (state_nxt[e][p] == OPERAND_REQ));
    end
  end
`endif

endmodule
