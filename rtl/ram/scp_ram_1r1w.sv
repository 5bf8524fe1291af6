module scp_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    parameter bit FORCE_MACRO = 1'b0,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_read_enable,
    input  logic [ADDR_WIDTH-1:0] i_read_addr,
    output logic [     WIDTH-1:0] o_read_data,
    input  logic                  i_write_enable,
    input  logic [ADDR_WIDTH-1:0] i_write_addr,
    input  logic [     WIDTH-1:0] i_write_data,
    input  logic [     WIDTH-1:0] i_write_mask
);

  // a read of the address written in the same cycle returns the old data

  localparam int FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACRO = FORCE_MACRO || (DEPTH * WIDTH > FLOP_LIMIT_BITS);
  localparam int SLICE_WIDTH = 64;
  localparam int SLICES = (WIDTH + SLICE_WIDTH - 1) / SLICE_WIDTH;
  localparam int MACRO_DEPTH = (DEPTH <= 64) ? 64 : 128;
  localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (!USE_MACRO) begin : g_flops

    logic [WIDTH-1:0] memory[DEPTH];
    logic [WIDTH-1:0] read_data_r;

    always_ff @(posedge i_clk) begin
      if (i_read_enable) begin
        read_data_r <= memory[i_read_addr];
      end
      if (i_write_enable) begin
        memory[i_write_addr] <= (memory[i_write_addr] & ~i_write_mask) |
            (i_write_data & i_write_mask);
      end
    end

    assign o_read_data = read_data_r;

  end else begin : g_macros

    logic [MACRO_ADDR_WIDTH-1:0] macro_read_addr;
    logic [MACRO_ADDR_WIDTH-1:0] macro_write_addr;
    logic [ROWS-1:0] row_read_enable;
    logic [ROWS-1:0] row_write_enable;
    logic [SLICES*SLICE_WIDTH-1:0] write_data_padded;
    logic [SLICES*SLICE_WIDTH-1:0] write_mask_padded;
    logic [WIDTH-1:0] read_data_rows[ROWS];

    assign write_data_padded = (SLICES * SLICE_WIDTH)'(i_write_data);
    assign write_mask_padded = (SLICES * SLICE_WIDTH)'(i_write_mask);

    // row decode
    if (ROWS > 1) begin : g_rows
      logic [ROW_WIDTH-1:0] read_row;
      logic [ROW_WIDTH-1:0] write_row;
      logic [ROW_WIDTH-1:0] read_row_r;

      assign {read_row, macro_read_addr}   = i_read_addr;
      assign {write_row, macro_write_addr} = i_write_addr;

      for (genvar row = 0; row < ROWS; row++) begin : g_enable
        assign row_read_enable[row]  = i_read_enable && (read_row == ROW_WIDTH'(row));
        assign row_write_enable[row] = i_write_enable && (write_row == ROW_WIDTH'(row));
      end

      always_ff @(posedge i_clk) begin
        if (i_read_enable) begin
          read_row_r <= read_row;
        end
      end

      assign o_read_data = read_data_rows[read_row_r];
    end else begin : g_one_row
      assign macro_read_addr = MACRO_ADDR_WIDTH'(i_read_addr);
      assign macro_write_addr = MACRO_ADDR_WIDTH'(i_write_addr);
      assign row_read_enable = i_read_enable;
      assign row_write_enable = i_write_enable;
      assign o_read_data = read_data_rows[0];
    end

    // macro array
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
        localparam int LOW = slice * SLICE_WIDTH;
        localparam int USED = (WIDTH - LOW < SLICE_WIDTH) ? WIDTH - LOW : SLICE_WIDTH;

        logic [SLICE_WIDTH-1:0] slice_read_data;

        // the macros keep rdata_out while ren_in is low, so no holding register is needed here
        if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .rdata_out(slice_read_data),
              .wen_in   (row_write_enable[row]),
              .ren_in   (row_read_enable[row]),
              .raddr_in (macro_read_addr),
              .waddr_in (macro_write_addr),
              .wdata_in (write_data_padded[LOW+:SLICE_WIDTH]),
              .wmask_in (write_mask_padded[LOW+:SLICE_WIDTH])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .rdata_out(slice_read_data),
              .wen_in   (row_write_enable[row]),
              .ren_in   (row_read_enable[row]),
              .raddr_in (macro_read_addr),
              .waddr_in (macro_write_addr),
              .wdata_in (write_data_padded[LOW+:SLICE_WIDTH]),
              .wmask_in (write_mask_padded[LOW+:SLICE_WIDTH])
          );
        end

        assign read_data_rows[row][LOW+:USED] = slice_read_data[USED-1:0];

        if (USED < SLICE_WIDTH) begin : g_padding
          logic [SLICE_WIDTH-USED-1:0] read_padding_unused;
          assign read_padding_unused = slice_read_data[SLICE_WIDTH-1:USED];
        end
      end
    end

  end

  // assertions

  read_addr_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read_enable |-> 32'(i_read_addr) < DEPTH);

  write_addr_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write_enable |-> 32'(i_write_addr) < DEPTH);

  enables_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_read_enable, i_write_enable}
  ));

endmodule
