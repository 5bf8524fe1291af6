module scp_lsu_elem_bus
  import scp_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic     [           1:0] i_dshift,
    input  logic                      i_d_ar,
    input  logic                      i_d_aw,
    input  logic     [AXI_ADDR_W-1:0] i_d_addr,
    input  logic     [           4:0] i_d_pos,
    input  eg_data_t                  i_store_data,
    input  logic                      i_take_open,
    output logic                      o_ar_space,
    output logic                      o_aw_space,
    output logic                      o_r_take,
    output eg_data_t                  o_acc,
    output logic                      o_reads_idle,
    output logic                      o_ar_idle,
    output logic                      o_writes_idle,
    output logic                      o_axi_arvalid,
    input  logic                      i_axi_arready,
    output logic     [  AXI_ID_W-1:0] o_axi_arid,
    output logic     [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic     [           2:0] o_axi_arsize,
    input  logic                      i_axi_rvalid,
    output logic                      o_axi_rready,
    input  logic     [  AXI_ID_W-1:0] i_axi_rid,
    input  logic     [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic     [           1:0] i_axi_rresp,
    output logic                      o_axi_awvalid,
    input  logic                      i_axi_awready,
    output logic     [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic     [           2:0] o_axi_awsize,
    output logic                      o_axi_wvalid,
    input  logic                      i_axi_wready,
    output logic     [AXI_DATA_W-1:0] o_axi_wdata,
    output logic     [AXI_STRB_W-1:0] o_axi_wstrb,
    input  logic                      i_axi_bvalid,
    output logic                      o_axi_bready,
    input  logic     [           1:0] i_axi_bresp,
    output logic                      o_rerr_valid,
    output logic     [           1:0] o_rerr_resp,
    output logic     [AXI_ADDR_W-1:0] o_rerr_addr,
    output logic                      o_berr_valid,
    output logic     [           1:0] o_berr_resp,
    output logic     [AXI_ADDR_W-1:0] o_berr_addr
);

  localparam int unsigned RT_DEPTH = AXI_MAX_RD;
  localparam int unsigned RT_W = $clog2(RT_DEPTH);
  localparam int unsigned BT_DEPTH = AXI_MAX_WR;
  localparam int unsigned BT_W = $clog2(BT_DEPTH);

  // one read on the bus
  typedef struct packed {
    logic [4:0]            pos;
    logic [4:0]            lane;
    logic [AXI_ADDR_W-1:0] addr;
  } rtrack_t;

  logic [2:0] elem_bytes;
  logic       r_take;

  assign elem_bytes = 3'd1 << i_dshift;

  // bus-side space
  logic ar_valid_r;
  logic [AXI_ADDR_W-1:0] ar_addr_r;
  logic [AXI_ID_W-1:0] ar_id_r;
  logic [RT_W:0] rt_count_r;
  logic aw_valid_r;
  logic [AXI_ADDR_W-1:0] aw_addr_r;
  logic w_valid_r;
  eg_data_t w_data_r;
  logic [AXI_STRB_W-1:0] w_strb_r;
  logic [BT_W:0] bt_count_r;
  logic ar_space;
  logic aw_space;

  assign ar_space = (!ar_valid_r || i_axi_arready) && rt_count_r != (RT_W + 1)'(RT_DEPTH);
  assign aw_space = (!aw_valid_r || i_axi_awready) && (!w_valid_r || i_axi_wready) &&
      bt_count_r != (BT_W + 1)'(BT_DEPTH);

  // read channel
  rtrack_t rt_r[RT_DEPTH];
  logic [RT_W-1:0] rt_head_r;
  logic [4:0] r_lane;
  logic [4:0] r_pos;

  assign o_axi_arvalid = ar_valid_r && i_rst_n;
  assign o_axi_arid = ar_id_r;
  assign o_axi_araddr = ar_addr_r;
  assign o_axi_arsize = {1'b0, i_dshift};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
      ar_addr_r  <= '0;
      ar_id_r    <= '0;
    end else begin
      if (ar_valid_r && i_axi_arready) begin
        ar_valid_r <= 1'b0;
      end
      if (i_d_ar) begin
        ar_valid_r <= 1'b1;
        ar_addr_r  <= i_d_addr;
        ar_id_r    <= AXI_ID_W'(rt_head_r + RT_W'(rt_count_r));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_d_ar) begin
      rt_r[RT_W'(rt_head_r+RT_W'(rt_count_r))] <= '{
          pos: i_d_pos,
          lane: i_d_addr[4:0],
          addr: i_d_addr
      };
    end
  end

  // write channels
  logic [AXI_ADDR_W-1:0] bt_addr_r[BT_DEPTH];
  logic [BT_W-1:0] bt_head_r;
  eg_data_t store_elem;
  logic b_take;

  always_comb begin
    store_elem = i_store_data >> {i_d_pos, 3'd0};
    case (i_dshift)
      2'd0: store_elem = store_elem & eg_data_t'(32'h0000_00ff);
      2'd1: store_elem = store_elem & eg_data_t'(32'h0000_ffff);
      default: store_elem = store_elem & eg_data_t'(32'hffff_ffff);
    endcase
  end

  assign o_axi_awvalid = aw_valid_r && i_rst_n;
  assign o_axi_awaddr = aw_addr_r;
  assign o_axi_awsize = {1'b0, i_dshift};
  assign o_axi_wvalid = w_valid_r && i_rst_n;
  assign o_axi_wdata = w_data_r;
  assign o_axi_wstrb = w_strb_r;
  assign o_axi_bready = i_rst_n;
  assign b_take = i_axi_bvalid && bt_count_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      aw_addr_r  <= '0;
      w_valid_r  <= 1'b0;
      w_data_r   <= '0;
      w_strb_r   <= '0;
      bt_head_r  <= '0;
      bt_count_r <= '0;
    end else begin
      if (aw_valid_r && i_axi_awready) begin
        aw_valid_r <= 1'b0;
      end
      if (w_valid_r && i_axi_wready) begin
        w_valid_r <= 1'b0;
      end
      if (i_d_aw) begin
        aw_valid_r <= 1'b1;
        aw_addr_r  <= i_d_addr;
        w_valid_r  <= 1'b1;
        w_data_r   <= store_elem << {i_d_addr[4:0], 3'd0};
        w_strb_r   <= ((AXI_STRB_W'(1) << elem_bytes) - 1'b1) << i_d_addr[4:0];
      end
      if (b_take) begin
        bt_head_r <= bt_head_r + 1'b1;
      end
      bt_count_r <= bt_count_r + (BT_W + 1)'(i_d_aw) - (BT_W + 1)'(b_take);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_d_aw) begin
      bt_addr_r[BT_W'(bt_head_r+BT_W'(bt_count_r))] <= i_d_addr;
    end
  end

  assign o_berr_valid = b_take && i_axi_bresp[1];
  assign o_berr_resp  = i_axi_bresp;
  assign o_berr_addr  = bt_addr_r[bt_head_r];

  // Read data. Every read in flight has its own id, so responses can return in any order. Each
  // is parked under its id and taken into the eg in issue order.
  eg_data_t acc_r;
  logic [RT_DEPTH-1:0][ELEN-1:0] rbuf_r;
  logic [RT_DEPTH-1:0] rgot_r;
  logic [AXI_ID_W-1:0] r_id;
  logic r_arrive;
  logic [ELEN-1:0] r_head_elem;

  assign o_axi_rready = i_rst_n;
  assign r_arrive = i_axi_rvalid;
  assign r_id = i_axi_rid;
  assign r_take = rt_count_r != '0 && rgot_r[rt_head_r] && i_take_open;
  assign r_lane = rt_r[r_id].lane;
  assign r_pos = rt_r[rt_head_r].pos;
  assign r_head_elem = rbuf_r[rt_head_r];
  assign o_rerr_valid = r_arrive && i_axi_rresp[1];
  assign o_rerr_resp = i_axi_rresp;
  assign o_rerr_addr = rt_r[r_id].addr;

  always_ff @(posedge i_clk) begin
    if (r_arrive) begin
      rbuf_r[r_id] <= ELEN'(i_axi_rdata >> {r_lane, 3'd0});
    end
    if (r_take) begin
      case (i_dshift)
        2'd0: acc_r[{r_pos, 3'd0}+:8] <= r_head_elem[7:0];
        2'd1: acc_r[{r_pos, 3'd0}+:16] <= r_head_elem[15:0];
        default: acc_r[{r_pos, 3'd0}+:32] <= r_head_elem;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rt_head_r <= '0;
      rt_count_r <= '0;
      rgot_r <= '0;
    end else begin
      if (r_take) begin
        rt_head_r <= rt_head_r + 1'b1;
        rgot_r[rt_head_r] <= 1'b0;
      end
      if (r_arrive) begin
        rgot_r[r_id] <= 1'b1;
      end
      rt_count_r <= rt_count_r + (RT_W + 1)'(i_d_ar) - (RT_W + 1)'(r_take);
    end
  end

  assign o_ar_space = ar_space;
  assign o_aw_space = aw_space;
  assign o_r_take = r_take;
  assign o_acc = acc_r;
  assign o_reads_idle = rt_count_r == '0;
  assign o_ar_idle = !ar_valid_r;
  assign o_writes_idle = bt_count_r == '0 && !aw_valid_r && !w_valid_r;

`ifndef SYNTHESIS
  reads_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rt_count_r <= (RT_W + 1)'(RT_DEPTH));

  writes_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bt_count_r <= (BT_W + 1)'(BT_DEPTH));

  r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_rvalid |-> rt_count_r != '0 && !rgot_r[i_axi_rid]);

  b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_bvalid |-> bt_count_r != '0);

  ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_araddr
  ));

  aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      o_axi_awaddr
  ));
`endif

endmodule
