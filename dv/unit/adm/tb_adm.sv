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

`define GTM_ADM_RUN(ENV) \
    case (kind) \
      "charge":     ENV.t_charge(); \
      "alpha":      ENV.t_alpha(); \
      "hysteresis": ENV.t_hysteresis(); \
      "global":     ENV.t_global(); \
      "lossy":      ENV.t_lossy(); \
      "overrun":    ENV.t_overrun(); \
      "headroom":   ENV.t_headroom(); \
      "spill_set":  ENV.t_spill_set(); \
      "spill_exit": ENV.t_spill_exit(); \
      "handover":   ENV.t_handover(); \
      "latency":    ENV.t_latency(); \
      "reset":      ENV.t_reset(); \
      "random":     ENV.t_random(frames); \
      "room_edge":  ENV.t_room_edge(); \
      "reserve_off": ENV.t_reserve_off(); \
      "raised_level": ENV.t_raised_level(); \
      "handover_room": ENV.t_handover_room(); \
      default: begin \
        $display("TEST FAILED: unknown test %s", test_name); \
        $finish; \
      end \
    endcase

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

    if (unit == "l2s") begin
      `GTM_ADM_RUN(u_l2s)
    end else if (unit == "s2l") begin
      `GTM_ADM_RUN(u_s2l)
    end else begin
      $display("TEST FAILED: unknown unit in %s", test_name);
      $finish;
    end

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
