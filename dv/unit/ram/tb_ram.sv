// Random check of the ASAP7 RAM wrappers against a reference memory.
module tb_ram;

  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  int   errors = 0;
  int   seed = 1;

  always #1 clk = ~clk;

  // SINGLE-PORT SHAPES
  gtm_ram_sp_check #(
    .DEPTH(2048),
    .WIDTH(512)
  ) u_sp_pool_data (
    .i_clk(clk),
    .o_errors()
  );
  gtm_ram_sp_check #(
    .DEPTH(2048),
    .WIDTH(20)
  ) u_sp_pool_link (
    .i_clk(clk),
    .o_errors()
  );
  gtm_ram_sp_check #(
    .DEPTH(256),
    .WIDTH(1024)
  ) u_sp_staging (
    .i_clk(clk),
    .o_errors()
  );
  gtm_ram_sp_check #(
    .DEPTH(64),
    .WIDTH(512)
  ) u_sp_landing (
    .i_clk(clk),
    .o_errors()
  );
  gtm_ram_sp_check #(
    .DEPTH(1024),
    .WIDTH(10)
  ) u_sp_segments (
    .i_clk(clk),
    .o_errors()
  );
  gtm_ram_sp_check #(
    .DEPTH(300),
    .WIDTH(100)
  ) u_sp_odd (
    .i_clk(clk),
    .o_errors()
  );
  gtm_ram_sp_check #(
    .DEPTH(8),
    .WIDTH(512)
  ) u_sp_flops (
    .i_clk(clk),
    .o_errors()
  );

  // REGISTER-FILE SHAPES
  gtm_rf_check #(
    .DEPTH(32),
    .WIDTH(512)
  ) u_rf_block_store (
    .i_clk(clk),
    .o_errors()
  );
  gtm_rf_check #(
    .DEPTH(200),
    .WIDTH(70)
  ) u_rf_odd (
    .i_clk(clk),
    .o_errors()
  );
  gtm_rf_check #(
    .DEPTH(288),
    .WIDTH(64)
  ) u_rf_counters (
    .i_clk(clk),
    .o_errors()
  );
  gtm_rf_check #(
    .DEPTH(8),
    .WIDTH(128)
  ) u_rf_flops (
    .i_clk(clk),
    .o_errors()
  );

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) begin
      test = "random";
    end
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    repeat (CYCLES) @(posedge clk);
    errors = u_sp_pool_data.errors + u_sp_pool_link.errors + u_sp_staging.errors
           + u_sp_landing.errors + u_sp_segments.errors + u_sp_odd.errors + u_sp_flops.errors
           + u_rf_block_store.errors + u_rf_odd.errors + u_rf_counters.errors + u_rf_flops.errors;
    if (errors != 0) begin
      $display("TEST FAILED: %0d read mismatches", errors);
    end else if (u_sp_pool_data.checks < CYCLES / 4 || u_rf_block_store.checks < CYCLES / 4) begin
      $display("TEST FAILED: too few checked reads");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

  initial begin
    #(4 * CYCLES + 1000);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule

// Drives one single-port wrapper and compares every output cycle with a
// reference that holds the last read word, as the behavioural model does.
module gtm_ram_sp_check #(
  parameter  int DEPTH  = 256,
  parameter  int WIDTH  = 64,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic i_clk,
  output int   o_errors
);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] ref_mem               [DEPTH];
  logic [ DEPTH-1:0] written = '0;
  logic [ WIDTH-1:0] expected;
  logic              expected_valid = 1'b0;
  int                errors = 0;
  int                checks = 0;

  assign o_errors = errors;

  gtm_ram_sp #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_dut (
    .i_clk  (i_clk),
    .i_en   (en),
    .i_we   (we),
    .i_addr (addr),
    .i_wdata(wdata),
    .o_rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word[i+:32] = $urandom;
    end
    return word[WIDTH-1:0];
  endfunction

  initial begin
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    forever begin
      @(negedge i_clk);
      if (expected_valid) begin
        checks++;
        if (rdata !== expected) begin
          errors++;
          if (errors < 5) begin
            $display("%m: read mismatch at %0t: got %h expected %h", $time, rdata, expected);
          end
        end
      end
      en   = ($urandom % 4) != 0;
      we   = ($urandom % 2) == 0;
      addr = ADDR_W'($urandom % DEPTH);
      if (!we && !written[addr]) begin
        we = 1'b1;
      end
      wdata = random_word();
      @(posedge i_clk);
      if (en && we) begin
        ref_mem[addr] = wdata;
        written[addr] = 1'b1;
      end else if (en) begin
        expected = ref_mem[addr];
        expected_valid = 1'b1;
      end
    end
  end

endmodule

// Drives one 1R1W wrapper with independent read and write streams, same
// address collisions included, and expects the old word on a collision.
module gtm_rf_check #(
  parameter  int DEPTH  = 32,
  parameter  int WIDTH  = 64,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic i_clk,
  output int   o_errors
);

  logic              we;
  logic              re;
  logic [ADDR_W-1:0] waddr;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] ref_mem               [DEPTH];
  logic [ DEPTH-1:0] written = '0;
  logic [ WIDTH-1:0] expected;
  logic              expected_valid = 1'b0;
  int                errors = 0;
  int                checks = 0;

  assign o_errors = errors;

  gtm_rf_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_dut (
    .i_clk  (i_clk),
    .i_we   (we),
    .i_waddr(waddr),
    .i_wdata(wdata),
    .i_re   (re),
    .i_raddr(raddr),
    .o_rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word[i+:32] = $urandom;
    end
    return word[WIDTH-1:0];
  endfunction

  initial begin
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    forever begin
      @(negedge i_clk);
      if (expected_valid) begin
        checks++;
        if (rdata !== expected) begin
          errors++;
          if (errors < 5) begin
            $display("%m: read mismatch at %0t: got %h expected %h", $time, rdata, expected);
          end
        end
      end
      we = ($urandom % 2) == 0;
      waddr = ADDR_W'($urandom % DEPTH);
      wdata = random_word();
      re = ($urandom % 3) != 0;
      raddr = (($urandom % 4) == 0) ? waddr : ADDR_W'($urandom % DEPTH);
      if (re && !written[raddr]) begin
        re = 1'b0;
      end
      @(posedge i_clk);
      if (re) begin
        expected = ref_mem[raddr];
        expected_valid = 1'b1;
      end
      if (we) begin
        ref_mem[waddr] = wdata;
        written[waddr] = 1'b1;
      end
    end
  end

endmodule
