// Single-port RAM built from ASAP7 SRAM macros, tiled by depth and width.
module gtm_ram_sp_asap7 #(
    parameter  int DEPTH  = 2048,
    parameter  int WIDTH  = 512,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // MACRO TABLE
  // Sizes are the macros' LEF outlines in units of 10 nm.
  localparam int NUM_MACROS = 8;
  localparam int MACRO_DEPTHS[NUM_MACROS] = '{256, 64, 2048, 256, 256, 256, 512, 64};
  localparam int MACRO_WIDTHS[NUM_MACROS] = '{256, 256, 39, 128, 64, 32, 8, 28};
  localparam int MACRO_SIZE_X[NUM_MACROS] = '{3325, 3325, 2033, 1672, 1672, 836, 418, 1463};
  localparam int MACRO_SIZE_Y[NUM_MACROS] = '{8400, 4680, 16660, 8400, 4200, 4200, 4200, 600};
  localparam longint HALO = 400;  // 2 um on each side, as the macro placer keeps
  localparam longint MACRO_OVERHEAD = 5_000_000;  // 500 um2 of pin access and power ring

  // The cheapest tiling counts every macro at its outline plus halo plus a
  // fixed overhead, so a few large macros beat many small ones of equal bits.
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
  logic [MACRO_ADDR_W-1:0]            macro_addr;
  logic [       ROW_W-1:0]            row;
  logic [       PAD_W-1:0]            wdata_padded;
  logic [        ROWS-1:0][PAD_W-1:0] row_rdata;
  logic                               rd;
  logic                               rd_r;  // a read was issued last cycle
  logic [       WIDTH-1:0]            rd_word;
  logic [       WIDTH-1:0]            hold_r;

  if (ADDR_W > MACRO_ADDR_W) begin : g_deep
    assign macro_addr = i_addr[MACRO_ADDR_W-1:0];
    assign row        = ROW_W'(i_addr[ADDR_W-1:MACRO_ADDR_W]);
  end else begin : g_shallow
    assign macro_addr = MACRO_ADDR_W'(i_addr);
    assign row        = '0;
  end

  assign wdata_padded = PAD_W'(i_wdata);
  assign rd           = i_en && !i_we;

  // MACRO ARRAY
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic ce;

    assign ce = i_en && (row == ROW_W'(r));

    for (genvar c = 0; c < COLS; c++) begin : g_col
      logic [MACRO_WIDTH-1:0] wd;
      logic [MACRO_WIDTH-1:0] rd_out;

      assign wd = wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH];
      assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = rd_out;

      case (MACRO)
        0: begin : g_m
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd_out)
          );
        end
        1: begin : g_m
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd_out)
          );
        end
        2: begin : g_m
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd_out)
          );
        end
        3: begin : g_m
          fakeram_256x128 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd_out)
          );
        end
        4: begin : g_m
          fakeram_256x64 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd_out)
          );
        end
        5: begin : g_m
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd_out)
          );
        end
        6: begin : g_m
          fakeram_512x8 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd_out)
          );
        end
        default:
        begin : g_m
          fakeram7_64x28 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd_out)
          );
        end
      endcase
    end
  end

  // READ MUX AND HOLD
  // A macro drives rd_out on every enabled cycle, writes included, and leaves
  // it undefined otherwise. The model keeps the last read word until the next
  // read, so the word is held here. rd_r has no reset because it is rewritten
  // from i_en and i_we every cycle.
  always_ff @(posedge i_clk) begin
    rd_r <= rd;
    if (rd_r) begin
      hold_r <= rd_word;
    end
  end

  if (ROWS > 1) begin : g_row_mux
    logic [ROW_W-1:0] rd_row_r;

    always_ff @(posedge i_clk) begin
      if (rd) begin
        rd_row_r <= row;
      end
    end

    assign rd_word = row_rdata[rd_row_r][WIDTH-1:0];
  end else begin : g_one_row
    assign rd_word = row_rdata[0][WIDTH-1:0];
  end

  assign o_rdata = rd_r ? rd_word : hold_r;

endmodule
