// Register file with one read and one write port built from ASAP7 macros.
module gtm_ram_rf_asap7 #(
    parameter  int DEPTH  = 32,
    parameter  int WIDTH  = 512,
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

  // MACRO TABLE
  // Sizes are the macros' LEF outlines in units of 10 nm.
  localparam int NUM_MACROS = 3;
  localparam int MACRO_DEPTHS[NUM_MACROS] = '{128, 64, 32};
  localparam int MACRO_WIDTHS[NUM_MACROS] = '{64, 64, 46};
  localparam int MACRO_SIZE_X[NUM_MACROS] = '{836, 836, 608};
  localparam int MACRO_SIZE_Y[NUM_MACROS] = '{3360, 2800, 1680};
  localparam longint HALO = 400;  // 2 um on each side, as the macro placer keeps
  localparam longint MACRO_OVERHEAD = 5_000_000;  // 500 um2 of pin access and power ring

  // Same cost as in the single-port wrapper (outline, halo and overhead)
  function automatic int pick_macro();
    longint best_cost;
    int     best;
    best_cost = -1;
    best = 0;
    for (int m = 0; m < NUM_MACROS; m++) begin
      int     tiles;
      longint cost;
      tiles = ((DEPTH + MACRO_DEPTHS[m] - 1) / MACRO_DEPTHS[m])
            * ((WIDTH + MACRO_WIDTHS[m] - 1) / MACRO_WIDTHS[m]);
      cost = longint'(tiles)
           * ((longint'(MACRO_SIZE_X[m]) + HALO) * (longint'(MACRO_SIZE_Y[m]) + HALO)
              + MACRO_OVERHEAD);
      if (best_cost < 0 || cost < best_cost) begin
        best_cost = cost;
        best = m;
      end
    end
    return best;
  endfunction

  localparam int MACRO = pick_macro();
  localparam int MACRO_DEPTH = MACRO_DEPTHS[MACRO];
  localparam int MACRO_WIDTH = MACRO_WIDTHS[MACRO];
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PAD_W = COLS * MACRO_WIDTH;

  // ADDRESS SPLIT
  logic [MACRO_ADDR_W-1:0]            macro_waddr;
  logic [MACRO_ADDR_W-1:0]            macro_raddr;
  logic [       ROW_W-1:0]            wrow;
  logic [       ROW_W-1:0]            rrow;
  logic [       PAD_W-1:0]            wdata_padded;
  logic [        ROWS-1:0][PAD_W-1:0] row_rdata;
  logic                               rd_r;  // a read was issued last cycle
  logic [       WIDTH-1:0]            rd_word;
  logic [       WIDTH-1:0]            hold_r;

  if (ADDR_W > MACRO_ADDR_W) begin : g_deep
    assign macro_waddr = i_waddr[MACRO_ADDR_W-1:0];
    assign macro_raddr = i_raddr[MACRO_ADDR_W-1:0];
    assign wrow        = ROW_W'(i_waddr[ADDR_W-1:MACRO_ADDR_W]);
    assign rrow        = ROW_W'(i_raddr[ADDR_W-1:MACRO_ADDR_W]);
  end else begin : g_shallow
    assign macro_waddr = MACRO_ADDR_W'(i_waddr);
    assign macro_raddr = MACRO_ADDR_W'(i_raddr);
    assign wrow        = '0;
    assign rrow        = '0;
  end

  assign wdata_padded = PAD_W'(i_wdata);

  // MACRO ARRAY
  // The write mask is active high and tied on, because the wrapper writes
  // whole words.
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic wen;
    logic ren;

    assign wen = i_we && (wrow == ROW_W'(r));
    assign ren = i_re && (rrow == ROW_W'(r));

    for (genvar c = 0; c < COLS; c++) begin : g_col
      logic [MACRO_WIDTH-1:0] wd;
      logic [MACRO_WIDTH-1:0] rd_out;

      assign wd = wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH];
      assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = rd_out;

      case (MACRO)
        0: begin : g_m
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (ren),
              .raddr_in (macro_raddr),
              .rdata_out(rd_out),
              .wen_in   (wen),
              .waddr_in (macro_waddr),
              .wdata_in (wd),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
        1: begin : g_m
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (ren),
              .raddr_in (macro_raddr),
              .rdata_out(rd_out),
              .wen_in   (wen),
              .waddr_in (macro_waddr),
              .wdata_in (wd),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
        default:
        begin : g_m
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (ren),
              .raddr_in (macro_raddr),
              .rdata_out(rd_out),
              .wen_in   (wen),
              .waddr_in (macro_waddr),
              .wdata_in (wd),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      endcase
    end
  end

  // READ MUX AND HOLD
  // The macro's output is only defined after a read, so the word is held here
  // as the model holds it. A read of the address written in the same cycle is
  // taken to return the old word like the model. The macro's Liberty view does
  // not say, so callers that bypass the new word are the safe ones.
  always_ff @(posedge i_clk) begin
    rd_r <= i_re;
    if (rd_r) begin
      hold_r <= rd_word;
    end
  end

  if (ROWS > 1) begin : g_row_mux
    logic [ROW_W-1:0] rd_row_r;

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rd_row_r <= rrow;
      end
    end

    assign rd_word = row_rdata[rd_row_r][WIDTH-1:0];
  end else begin : g_one_row
    assign rd_word = row_rdata[0][WIDTH-1:0];
  end

  assign o_rdata = rd_r ? rd_word : hold_r;

endmodule
