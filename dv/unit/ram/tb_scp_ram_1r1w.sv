module ram_checker #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    parameter bit FORCE_MACRO = 1'b0,
    parameter int CYCLES = 20000,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  logic                  read_enable;
  logic [ADDR_WIDTH-1:0] read_addr;
  logic [     WIDTH-1:0] read_data;
  logic                  write_enable;
  logic [ADDR_WIDTH-1:0] write_addr;
  logic [     WIDTH-1:0] write_data;
  logic [     WIDTH-1:0] write_mask;

  scp_ram_1r1w #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .FORCE_MACRO(FORCE_MACRO)
  ) u_ram (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_read_enable (read_enable),
      .i_read_addr   (read_addr),
      .o_read_data   (read_data),
      .i_write_enable(write_enable),
      .i_write_addr  (write_addr),
      .i_write_data  (write_data),
      .i_write_mask  (write_mask)
  );

  logic [WIDTH-1:0] golden[DEPTH];
  logic [WIDTH-1:0] expected;
  logic expected_valid;
  int reads_checked;
  int collisions;
  int holds_checked;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  function automatic logic [WIDTH-1:0] random_mask();
    case ($urandom_range(
        3
    ))
      0: return '1;
      1: return '0;
      default: return random_word();
    endcase
  endfunction

  initial begin
    done = 1'b0;
    errors = 0;
    reads_checked = 0;
    collisions = 0;
    holds_checked = 0;
    expected_valid = 1'b0;
    read_enable = 1'b0;
    write_enable = 1'b0;
    read_addr = '0;
    write_addr = '0;
    write_data = '0;
    write_mask = '0;
    @(posedge rst_n);

    // fill every word so that later reads are fully known
    for (int word = 0; word < DEPTH; word++) begin
      @(negedge clk);
      write_enable = 1'b1;
      write_addr   = ADDR_WIDTH'(word);
      write_data   = random_word();
      write_mask   = '1;
      golden[word] = write_data;
    end
    @(negedge clk);
    write_enable = 1'b0;

    // random traffic, biased towards same-address collisions
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (expected_valid) begin
        if (read_data !== expected) begin
          errors++;
          if (errors <= 5) begin
            $error("DEPTH=%0d WIDTH=%0d cycle %0d: read %h, expected %h", DEPTH, WIDTH, cycle,
                   read_data, expected);
          end
        end
        if (read_enable) reads_checked++;
        else holds_checked++;
      end

      read_enable = ($urandom_range(9) < 6);
      read_addr = ADDR_WIDTH'($urandom_range(DEPTH - 1));
      write_enable = ($urandom_range(9) < 6);
      write_addr = ($urandom_range(3) == 0) ? read_addr : ADDR_WIDTH'($urandom_range(DEPTH - 1));
      write_data = random_word();
      write_mask = random_mask();

      if (read_enable) begin
        expected = golden[read_addr];
        expected_valid = 1'b1;
      end
      if (read_enable && write_enable && read_addr == write_addr) collisions++;
      if (write_enable) begin
        golden[write_addr] = (golden[write_addr] & ~write_mask) | (write_data & write_mask);
      end
    end

    if (reads_checked < CYCLES / 3 || holds_checked < CYCLES / 10 || collisions < CYCLES / 20) begin
      errors++;
      $error("DEPTH=%0d WIDTH=%0d: too little coverage (%0d reads, %0d holds, %0d collisions)",
             DEPTH, WIDTH, reads_checked, holds_checked, collisions);
    end
    $display(
        "DEPTH=%0d WIDTH=%0d FORCE_MACRO=%0d: %0d reads, %0d holds, %0d collisions, %0d errors",
        DEPTH, WIDTH, FORCE_MACRO, reads_checked, holds_checked, collisions, errors);
    done = 1'b1;
  end

endmodule

module tb_scp_ram_1r1w;

  localparam int CONFIGS = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [CONFIGS-1:0] done;
  int errors[CONFIGS];

  always #5 clk = ~clk;

  // flops, one 64-deep macro row, forced macro, 128-deep rows with a narrow last slice
  ram_checker #(
      .DEPTH(16),
      .WIDTH(32)
  ) u_flops (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[0]),
      .errors(errors[0])
  );

  ram_checker #(
      .DEPTH(48),
      .WIDTH(256)
  ) u_bank (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[1]),
      .errors(errors[1])
  );

  ram_checker #(
      .DEPTH      (16),
      .WIDTH      (32),
      .FORCE_MACRO(1'b1)
  ) u_forced (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[2]),
      .errors(errors[2])
  );

  ram_checker #(
      .DEPTH(128),
      .WIDTH(256)
  ) u_reorder (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[3]),
      .errors(errors[3])
  );

  ram_checker #(
      .DEPTH(300),
      .WIDTH(100)
  ) u_rows (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[4]),
      .errors(errors[4])
  );

  initial begin
    int total;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    wait (&done);
    total = 0;
    foreach (errors[index]) total += errors[index];
    if (total != 0) $fatal(1, "FAIL: %0d errors", total);
    $display("PASS");
    $finish;
  end

  initial begin
    #10_000_000;
    $fatal(1, "FAIL: watchdog");
  end

endmodule
