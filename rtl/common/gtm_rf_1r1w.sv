// Register-file wrapper with one read and one write port, read data a cycle later.
module gtm_rf_1r1w #(
    parameter  int DEPTH  = 32,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef GTM_ASAP7
  // ASAP7 MAPPING
  localparam int FLOP_MAX_BITS = 4096;  // larger memories are refused by synthesis

  if (DEPTH * WIDTH > FLOP_MAX_BITS) begin : g_macro
    gtm_ram_rf_asap7 #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macro (
        .i_clk  (i_clk),
        .i_we   (i_we),
        .i_waddr(i_waddr),
        .i_wdata(i_wdata),
        .i_re   (i_re),
        .i_raddr(i_raddr),
        .o_rdata(o_rdata)
    );
  end else begin : g_flops
    // A read of the address written in the same cycle returns the old word.
    // Callers that need the new word bypass it themselves.
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        rdata_r <= mem[i_raddr];
      end
    end

    assign o_rdata = rdata_r;
  end
`else
  // BEHAVIOURAL MODEL
  // A read of the address written in the same cycle returns the old word.
  // Callers that need the new word bypass it themselves.
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem[i_waddr] <= i_wdata;
    end
    if (i_re) begin
      rdata_r <= mem[i_raddr];
    end
  end

  assign o_rdata = rdata_r;
`endif

endmodule
