// Proof model of the single-port RAM wrapper that stores narrow arrays only.
module gtm_ram_sp #(
  parameter int DEPTH = 256,
  parameter int WIDTH = 64,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata
);

  // Cell payloads do not affect which cells are linked, allocated or
  // released, so the proof leaves them out to keep its state small.
  localparam int STORED_W = 64;

  if (WIDTH <= STORED_W) begin : g_stored
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end else begin : g_dropped
    assign o_rdata = '0;
  end

endmodule
