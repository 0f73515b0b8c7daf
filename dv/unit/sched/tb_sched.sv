// Four-state testbench of the egress class arbiter, run in Icarus.
module tb_sched;
  import gtm_pkg::*;

  localparam int QUANTUM_BYTES = 1500;
  localparam int FRAME_BYTES = 1500;  // charged for every pick
  localparam int RESET_CYCLES = 8;
  localparam int NUM_PHASES = 4;
  localparam int MAX_ERRORS = 20;
  localparam int SPREAD_EQUAL = 3;  // pick counts from equal deficits
  localparam int SPREAD_CARRIED = 6;  // pick counts after unequal deficits

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // ARBITER
  logic [NUM_CLASSES-1:0]                strict = '0;
  logic [NUM_CLASSES-1:0][QUANTUM_W-1:0] quantum;
  logic [NUM_CLASSES-1:0]                ready = '0;
  logic [NUM_CLASSES-1:0]                eligible = '0;
  logic                                  charge_valid = 1'b0;
  logic [CLASS_W-1:0]                    charge_class = '0;
  logic [LEN_W-1:0]                      charge_bytes = '0;
  logic                                  sel_valid;
  logic [CLASS_W-1:0]                    sel_class;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_quantum
    assign quantum[c] = QUANTUM_W'(QUANTUM_BYTES);
  end

  gtm_sched_arb u_dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_strict      (strict),
    .i_quantum     (quantum),
    .i_ready       (ready),
    .i_eligible    (eligible),
    .i_charge_valid(charge_valid),
    .i_charge_class(charge_class),
    .i_charge_bytes(charge_bytes),
    .o_sel_valid   (sel_valid),
    .o_sel_class   (sel_class)
  );

  // PICK MONITOR
  // The choice shown in a cycle was registered from the inputs of the cycle
  // before, so each pick is judged against those inputs and counted in the
  // phase that was running when it was made.
  int                     phase = 0;
  int                     picks       [NUM_PHASES][NUM_CLASSES];
  int                     errors = 0;
  int                     cycle = 0;
  bit                     checking = 1'b0;
  logic [NUM_CLASSES-1:0] eligible_seen = '0;
  logic [NUM_CLASSES-1:0] strict_seen = '0;
  int                     phase_seen = 0;

  task automatic error(input string text);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  function automatic int highest(input logic [NUM_CLASSES-1:0] mask);
    highest = -1;
    for (int c = 0; c < NUM_CLASSES; c++) if (mask[c]) highest = c;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (checking) begin
      if ($isunknown(sel_valid) || $isunknown(sel_class)) begin
        error($sformatf("output unknown: o_sel_valid %b o_sel_class %b", sel_valid, sel_class));
      end else if (sel_valid) begin
        if (!eligible_seen[sel_class]) begin
          error($sformatf("class %0d picked while not eligible (eligible %b)", sel_class, eligible_seen));
        end else if ((strict_seen & eligible_seen) != '0 && int'(sel_class) != highest(strict_seen & eligible_seen)) begin
          error($sformatf("class %0d picked while strict class %0d was eligible", sel_class,
                          highest(strict_seen & eligible_seen)));
        end
        picks[phase_seen][sel_class]++;
      end
    end

    // Every pick is charged one frame in the next cycle
    charge_valid <= checking && sel_valid === 1'b1;
    charge_class <= sel_class;
    charge_bytes <= LEN_W'(FRAME_BYTES);
    eligible_seen <= eligible;
    strict_seen <= strict;
    phase_seen <= phase;
  end

  // STIMULUS
  task automatic run_phase(input int number, input logic [NUM_CLASSES-1:0] ready_mask,
                           input logic [NUM_CLASSES-1:0] eligible_mask, input int cycles);
    @(posedge clk);
    phase <= number;
    ready <= ready_mask;
    eligible <= eligible_mask;
    repeat (cycles) @(posedge clk);
  endtask

  // Every class of the mask picked, no other, and the counts within the spread
  // of the policy. A class keeps its turn while its deficit is not negative,
  // and the arbiter sees the charge of a pick two picks later (registered
  // choice, charge in the next cycle), so a turn can take three picks and a
  // deficit can reach minus three frames. Counts from equal deficits then
  // differ by at most three, and by at most six after a phase that left the
  // deficits unequal.
  task automatic check_shares(input int number, input logic [NUM_CLASSES-1:0] mask, input int spread);
    int least;
    int most;
    string counts;
    least = -1;
    most = 0;
    counts = "";
    for (int c = 0; c < NUM_CLASSES; c++) begin
      counts = {counts, $sformatf(" %0d", picks[number][c])};
      if (!mask[c]) begin
        if (picks[number][c] != 0) error($sformatf("phase %0d: class %0d picked %0d times outside %b", number, c,
                                                   picks[number][c], mask));
      end else begin
        if (picks[number][c] == 0) error($sformatf("phase %0d: class %0d never picked", number, c));
        if (least < 0 || picks[number][c] < least) least = picks[number][c];
        if (picks[number][c] > most) most = picks[number][c];
      end
    end
    $display("phase %0d: eligible %b, picks of classes 0 to 7:%s", number, mask, counts);
    if (most - least > spread)
      error($sformatf("phase %0d: pick counts differ by %0d, more than %0d", number, most - least, spread));
  endtask

  task automatic check_only(input int number, input int cls);
    string counts;
    counts = "";
    for (int c = 0; c < NUM_CLASSES; c++) counts = {counts, $sformatf(" %0d", picks[number][c])};
    $display("phase %0d: picks of classes 0 to 7:%s", number, counts);
    if (picks[number][cls] == 0) error($sformatf("phase %0d: strict class %0d never picked", number, cls));
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (c != cls && picks[number][c] != 0) begin
        error($sformatf("phase %0d: class %0d picked %0d times beside strict class %0d", number, c,
                        picks[number][c], cls));
      end
    end
  endtask

  // TESTS
  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "drr_rotation";
    for (int p = 0; p < NUM_PHASES; p++) for (int c = 0; c < NUM_CLASSES; c++) picks[p][c] = 0;
    if (test == "strict_priority") strict = 8'hA0;

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    checking <= 1'b1;

    // Icarus mis-compiles a case on a string, so the tests are an if chain
    if (test == "drr_rotation") begin
      run_phase(0, 8'hFF, 8'hFF, 2000);
      run_phase(1, 8'hF0, 8'hF0, 1000);
      run_phase(2, 8'h00, 8'h00, 8);
      check_shares(0, 8'hFF, SPREAD_EQUAL);
      check_shares(1, 8'hF0, SPREAD_CARRIED);
    end else if (test == "drr_upper_paused") begin
      // Classes 0 to 3 queued but paused from reset
      run_phase(0, 8'hFF, 8'hF0, 1000);
      run_phase(1, 8'hFF, 8'hFF, 1000);
      run_phase(2, 8'h00, 8'h00, 8);
      check_shares(0, 8'hF0, SPREAD_EQUAL);
      check_shares(1, 8'hFF, SPREAD_CARRIED);
    end else if (test == "strict_priority") begin
      // Classes 5 and 7 strict, the others under round robin
      run_phase(0, 8'hFF, 8'hFF, 300);
      run_phase(1, 8'hFF, 8'h7F, 300);
      run_phase(2, 8'hFF, 8'h5F, 1000);
      run_phase(3, 8'h00, 8'h00, 8);
      check_only(0, 7);
      check_only(1, 5);
      check_shares(2, 8'h5F, SPREAD_EQUAL);
    end else begin
      error($sformatf("unknown test %s", test));
    end

    if (errors != 0) $display("TEST FAILED: %0d errors", errors);
    else $display("TEST PASSED: %s", test);
    $finish;
  end

endmodule
