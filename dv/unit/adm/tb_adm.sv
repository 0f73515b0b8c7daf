// Unit testbench of gtm_adm: both variants, one selected by the test name.
module tb_adm;
  import gtm_pkg::*;

  localparam int HALF_PERIOD = 5;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  string  test_name;
  string  unit;
  string  kind;
  int     seed;
  int     frames;
  longint max_cycles;
  longint cycles = 0;
  bit     done = 1'b0;

  always #HALF_PERIOD clk = ~clk;

  tb_adm_env #(
    .DEEP (1'b0)
  ) u_l2s (
    .i_clk   (clk),
    .i_rst_n (rst_n)
  );

  tb_adm_env #(
    .DEEP (1'b1)
  ) u_s2l (
    .i_clk   (clk),
    .i_rst_n (rst_n)
  );

  // WATCHDOG
  always @(posedge clk) begin
    cycles++;
    if (cycles > max_cycles && !done) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  // TEST DISPATCH
  // Every test of either variant runs in its own process, so Verilator writes
  // each into its own C++ function rather than one function holding every
  // test body of both variants.
  bit test_started = 1'b0;
  bit test_claimed = 1'b0;
  bit test_done = 1'b0;

`define GTM_ADM_TEST_OF(ENV, UNIT, KIND, CALL) \
  initial begin \
    wait (test_started); \
    if (unit == UNIT && kind == KIND) begin \
      test_claimed = 1'b1; \
      ENV.CALL; \
      test_done = 1'b1; \
    end \
  end

`define GTM_ADM_TEST(KIND, CALL) \
  `GTM_ADM_TEST_OF(u_l2s, "l2s", KIND, CALL) \
  `GTM_ADM_TEST_OF(u_s2l, "s2l", KIND, CALL)

  `GTM_ADM_TEST("charge",        t_charge())
  `GTM_ADM_TEST("alpha",         t_alpha())
  `GTM_ADM_TEST("hysteresis",    t_hysteresis())
  `GTM_ADM_TEST("global",        t_global())
  `GTM_ADM_TEST("lossy",         t_lossy())
  `GTM_ADM_TEST("overrun",       t_overrun())
  `GTM_ADM_TEST("headroom",      t_headroom())
  `GTM_ADM_TEST("spill_set",     t_spill_set())
  `GTM_ADM_TEST("spill_exit",    t_spill_exit())
  `GTM_ADM_TEST("handover",      t_handover())
  `GTM_ADM_TEST("latency",       t_latency())
  `GTM_ADM_TEST("reset",         t_reset())
  `GTM_ADM_TEST("random",        t_random(frames))
  `GTM_ADM_TEST("room_edge",     t_room_edge())
  `GTM_ADM_TEST("reserve_off",   t_reserve_off())
  `GTM_ADM_TEST("raised_level",  t_raised_level())
  `GTM_ADM_TEST("handover_room", t_handover_room())
  `GTM_ADM_TEST("no_reserve",    t_no_reserve())

`undef GTM_ADM_TEST
`undef GTM_ADM_TEST_OF

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "l2s_charge";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 2000;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 3_000_000;
    void'($urandom(seed));
    unit = test_name.substr(0, 2);
    kind = test_name.substr(4, test_name.len() - 1);
    if (kind.len() > 6 && kind.substr(0, 5) == "random") kind = "random";
    $display("test %s seed %0d", test_name, seed);
    if ($test$plusargs("VERBOSE")) begin
      u_l2s.verbose = 1'b1;
      u_s2l.verbose = 1'b1;
    end

    repeat (12) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    #1;

    if (unit != "l2s" && unit != "s2l") begin
      $display("TEST FAILED: unknown unit in %s", test_name);
      $finish;
    end
    test_started = 1'b1;

    // Every dispatch process has woken by the next edge
    @(posedge clk);
    if (!test_claimed) begin
      $display("TEST FAILED: unknown test %s", test_name);
      $finish;
    end
    wait (test_done);

    done = 1'b1;
    if (u_l2s.errors + u_s2l.errors != 0) begin
      $display("TEST FAILED: %0d checker errors", u_l2s.errors + u_s2l.errors);
    end else begin
      $display("frames sent %0d, cycles %0d", u_l2s.n_frames_sent + u_s2l.n_frames_sent, cycles);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
