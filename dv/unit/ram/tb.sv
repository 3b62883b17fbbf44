// =============================================================================
// tb.sv : RAM wrapper testbench against reference arrays
// =============================================================================

`timescale 1ns / 1ps

module ram_sp_bench #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = 8,
    parameter OPS    = 4000
) (
    input  wire clk,
    output reg  done,
    output int  checks,
    output int  errors
);

  reg                en;
  reg                we;
  reg   [ADDR_W-1:0] addr;
  reg   [ WIDTH-1:0] wdata;
  wire  [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] model    [DEPTH];
  logic [ WIDTH-1:0] expected;

  isl_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = (word << 32) | WIDTH'($urandom());
    return word;
  endfunction

  task automatic drive(input bit do_en, input bit do_we, input int where,
                       input logic [WIDTH-1:0] data);
    en    <= do_en;
    we    <= do_we;
    addr  <= ADDR_W'(where);
    wdata <= data;
    @(posedge clk);
    #0.1;
    if (do_en && !do_we) begin
      expected = model[where];
      checks++;
      if (rdata !== expected) begin
        errors++;
        $display("ERROR sp %0dx%0d: read data %h expected %h", DEPTH, WIDTH, rdata, expected);
      end
    end
    if (do_en && do_we) model[where] = data;
  endtask

  initial begin
    done   = 0;
    checks = 0;
    errors = 0;
    en     = 0;
    we     = 0;
    addr   = '0;
    wdata  = '0;
    @(posedge clk);

    // Fill
    for (int a = 0; a < DEPTH; a++) drive(1, 1, a, random_word());

    // Random mix, with idle cycles between a read and its check
    for (int n = 0; n < OPS; n++) begin
      int kind;
      int where;
      kind  = $urandom_range(0, 9);
      where = (kind < 3) ? $urandom_range(0, 3) : $urandom_range(0, DEPTH - 1);
      if (kind < 5) drive(1, 0, where, random_word());
      else if (kind < 8) drive(1, 1, where, random_word());
      else drive(0, $urandom_range(0, 1), where, random_word());
    end
    drive(0, 0, 0, '0);
    done = 1;
  end

endmodule

module ram_1r1w_bench #(
    parameter DEPTH  = 16,
    parameter WIDTH  = 106,
    parameter ADDR_W = 4,
    parameter OPS    = 4000
) (
    input  wire clk,
    output reg  done,
    output int  checks,
    output int  errors
);

  reg                wr_en;
  reg   [ADDR_W-1:0] wr_addr;
  reg   [ WIDTH-1:0] wr_data;
  reg                rd_en;
  reg   [ADDR_W-1:0] rd_addr;
  wire  [ WIDTH-1:0] rd_data;

  logic [ WIDTH-1:0] model      [DEPTH];
  logic [ WIDTH-1:0] expected;
  int                collisions;

  isl_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = (word << 32) | WIDTH'($urandom());
    return word;
  endfunction

  task automatic drive(input bit do_wr, input int waddr, input logic [WIDTH-1:0] data,
                       input bit do_rd, input int raddr);
    wr_en   <= do_wr;
    wr_addr <= ADDR_W'(waddr);
    wr_data <= data;
    rd_en   <= do_rd;
    rd_addr <= ADDR_W'(raddr);
    @(posedge clk);
    #0.1;
    if (do_rd) begin
      expected = model[raddr];
      checks++;
      if (rd_data !== expected) begin
        errors++;
        $display("ERROR 1r1w %0dx%0d: read data %h expected %h", DEPTH, WIDTH, rd_data, expected);
      end
    end
    if (do_wr && do_rd && waddr == raddr) collisions++;
    if (do_wr) model[waddr] = data;
  endtask

  initial begin
    done       = 0;
    checks     = 0;
    errors     = 0;
    collisions = 0;
    wr_en      = 0;
    rd_en      = 0;
    wr_addr    = '0;
    rd_addr    = '0;
    wr_data    = '0;
    @(posedge clk);

    for (int a = 0; a < DEPTH; a++) drive(1, a, random_word(), 0, 0);

    for (int n = 0; n < OPS; n++) begin
      int waddr;
      int raddr;
      int previous_waddr;
      waddr = $urandom_range(0, DEPTH - 1);
      case ($urandom_range(
          0, 3
      ))
        0: raddr = waddr;
        1: raddr = previous_waddr;
        default: raddr = $urandom_range(0, DEPTH - 1);
      endcase
      previous_waddr = waddr;
      drive($urandom_range(0, 2) != 0, waddr, random_word(), $urandom_range(0, 2) != 0, raddr);
    end
    drive(0, 0, '0, 0, 0);
    $display("INFO 1r1w %0dx%0d: %0d read-write collisions", DEPTH, WIDTH, collisions);
    if (collisions < 100) begin
      errors++;
      $display("ERROR 1r1w: too few collisions exercised");
    end
    done = 1;
  end

endmodule

module tb;

  localparam BENCHES = 8;
  localparam MIN_CHECKS = 10000;

  reg clk = 0;
  always #1.28 clk = ~clk;

  wire [BENCHES-1:0] done;
  int                checks[BENCHES];
  int                errors[BENCHES];

  // Flops at the size limit
  ram_sp_bench #(
      .DEPTH (256),
      .WIDTH (16),
      .ADDR_W(8)
  ) u_sp_flops (
      .clk   (clk),
      .done  (done[0]),
      .checks(checks[0]),
      .errors(errors[0])
  );

  // Record buffer geometry, 2 x 2 macros
  ram_sp_bench #(
      .DEPTH (512),
      .WIDTH (512),
      .ADDR_W(9)
  ) u_sp_record_buffer (
      .clk   (clk),
      .done  (done[1]),
      .checks(checks[1]),
      .errors(errors[1])
  );

  // Padded width and depth
  ram_sp_bench #(
      .DEPTH (600),
      .WIDTH (300),
      .ADDR_W(10)
  ) u_sp_padded (
      .clk   (clk),
      .done  (done[2]),
      .checks(checks[2]),
      .errors(errors[2])
  );

  // Shallow and narrow over the limit
  ram_sp_bench #(
      .DEPTH (64),
      .WIDTH (100),
      .ADDR_W(6)
  ) u_sp_shallow (
      .clk   (clk),
      .done  (done[3]),
      .checks(checks[3]),
      .errors(errors[3])
  );

  // Receive FIFO geometry
  ram_1r1w_bench #(
      .DEPTH (16),
      .WIDTH (106),
      .ADDR_W(4)
  ) u_1r1w_fifo (
      .clk   (clk),
      .done  (done[4]),
      .checks(checks[4]),
      .errors(errors[4])
  );

  ram_1r1w_bench #(
      .DEPTH (128),
      .WIDTH (32),
      .ADDR_W(7)
  ) u_1r1w_limit (
      .clk   (clk),
      .done  (done[5]),
      .checks(checks[5]),
      .errors(errors[5])
  );

  // Macros, descriptor queue geometry
  ram_1r1w_bench #(
      .DEPTH (1024),
      .WIDTH (103),
      .ADDR_W(10)
  ) u_1r1w_macros (
      .clk   (clk),
      .done  (done[6]),
      .checks(checks[6]),
      .errors(errors[6])
  );

  // Macros with padded width and depth
  ram_1r1w_bench #(
      .DEPTH (300),
      .WIDTH (40),
      .ADDR_W(9)
  ) u_1r1w_padded (
      .clk   (clk),
      .done  (done[7]),
      .checks(checks[7]),
      .errors(errors[7])
  );

  // Watchdog
  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog expired");
  end

  initial begin
    int total_checks;
    int total_errors;
    wait (&done);
    total_checks = 0;
    total_errors = 0;
    for (int i = 0; i < BENCHES; i++) begin
      total_checks += checks[i];
      total_errors += errors[i];
    end
    $display("RESULT ram wrappers: %0d checks, %0d errors", total_checks, total_errors);
    if (total_errors != 0) $fatal(1, "TEST FAILED: %0d errors", total_errors);
    if (total_checks < MIN_CHECKS)
      $fatal(1, "TEST FAILED: only %0d checks, minimum %0d", total_checks, MIN_CHECKS);
    $display("TEST PASSED");
    $finish;
  end

endmodule
