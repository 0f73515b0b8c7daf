// Free-cell bitmap of one pool bank, searched in two levels into a short queue of ready cells.
module gtm_cell_alloc #(
    parameter int BANK_CELLS = 2048,
    parameter int RESERVED = 8,  // bank addresses below this are held at reset
    parameter int READY_DEPTH = 4,
    localparam int ADDR_W = $clog2(BANK_CELLS),
    localparam int CNT_W = $clog2(BANK_CELLS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // READY CELLS
    output logic              o_ready_valid,
    output logic [ADDR_W-1:0] o_ready_addr,
    input  logic              i_take,

    // RELEASES
    input logic              i_rel_a_valid,
    input logic [ADDR_W-1:0] i_rel_a_addr,
    input logic              i_rel_b_valid,
    input logic [ADDR_W-1:0] i_rel_b_addr,

    output logic [CNT_W-1:0] o_free_cells  // bitmap plus ready queue
);

  localparam int GROUP_W = (BANK_CELLS >= 1024) ? 64 : ((BANK_CELLS >= 64) ? 8 : 4);
  localparam int NUM_GROUPS = BANK_CELLS / GROUP_W;
  localparam int GROUP_IDX_W = $clog2(NUM_GROUPS);
  localparam int BIT_IDX_W = $clog2(GROUP_W);
  localparam int RQ_PTR_W = $clog2(READY_DEPTH);
  localparam int RQ_CNT_W = $clog2(READY_DEPTH + 1);

  function automatic logic [GROUP_IDX_W-1:0] first_group(input logic [NUM_GROUPS-1:0] vec);
    first_group = '0;
    for (int i = NUM_GROUPS - 1; i >= 0; i--) begin
      if (vec[i]) begin
        first_group = GROUP_IDX_W'(i);
      end
    end
  endfunction

  function automatic logic [BIT_IDX_W-1:0] first_bit(input logic [GROUP_W-1:0] vec);
    first_bit = '0;
    for (int i = GROUP_W - 1; i >= 0; i--) begin
      if (vec[i]) begin
        first_bit = BIT_IDX_W'(i);
      end
    end
  endfunction

  function automatic logic [BANK_CELLS-1:0] reset_map();
    for (int i = 0; i < BANK_CELLS; i++) begin
      reset_map[i] = (i >= RESERVED);
    end
  endfunction

  logic [NUM_GROUPS-1:0][GROUP_W-1:0] bitmap_r;
  logic [NUM_GROUPS-1:0][GROUP_W-1:0] bitmap_nxt;
  logic [NUM_GROUPS-1:0] summary_r;  // one cycle behind bitmap_r
  logic [NUM_GROUPS-1:0] summary_nxt;

  logic s1_valid_r;  // a group was chosen for the word search
  logic [GROUP_IDX_W-1:0] s1_group_r;
  logic s2_valid_r;  // group searched in the previous cycle
  logic [GROUP_IDX_W-1:0] s2_group_r;
  logic launch;
  logic [NUM_GROUPS-1:0] recent;
  logic [NUM_GROUPS-1:0] safe_groups;
  logic [GROUP_IDX_W-1:0] launch_group;
  logic [GROUP_W-1:0] word;
  logic hit;
  logic [ADDR_W-1:0] hit_addr;

  logic [ADDR_W-1:0] rq_mem_r[READY_DEPTH];
  logic [RQ_PTR_W-1:0] rq_rd_ptr_r;
  logic [RQ_PTR_W-1:0] rq_wr_ptr_r;
  logic [RQ_CNT_W-1:0] rq_count_r;
  logic [RQ_CNT_W-1:0] rq_count_nxt;
  logic [CNT_W-1:0] free_r;
  logic [CNT_W-1:0] free_nxt;

  // GROUP CHOICE
  // The summary lags the bitmap by a cycle, so the groups searched in this
  // and the previous cycle may look full when they are not. They are avoided
  // while another group has free cells, which keeps every search a hit.
  always_comb begin
    recent = '0;
    if (s1_valid_r) begin
      recent[s1_group_r] = 1'b1;
    end
    if (s2_valid_r) begin
      recent[s2_group_r] = 1'b1;
    end
    safe_groups = summary_r & ~recent;
    launch = (RQ_CNT_W'(READY_DEPTH) - rq_count_r > RQ_CNT_W'(s1_valid_r)) && (summary_r != '0);
    launch_group = (safe_groups != '0) ? first_group(safe_groups) : first_group(summary_r);
  end

  // WORD SEARCH
  assign word     = bitmap_r[s1_group_r];
  assign hit      = s1_valid_r && (word != '0);
  assign hit_addr = {s1_group_r, first_bit(word)};

  // BITMAP UPDATE
  always_comb begin
    bitmap_nxt = bitmap_r;
    if (hit) begin
      bitmap_nxt[s1_group_r][first_bit(word)] = 1'b0;
    end
    if (i_rel_a_valid) begin
      bitmap_nxt[i_rel_a_addr[ADDR_W-1:BIT_IDX_W]][i_rel_a_addr[BIT_IDX_W-1:0]] = 1'b1;
    end
    if (i_rel_b_valid) begin
      bitmap_nxt[i_rel_b_addr[ADDR_W-1:BIT_IDX_W]][i_rel_b_addr[BIT_IDX_W-1:0]] = 1'b1;
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      summary_nxt[g] = |bitmap_r[g];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bitmap_r   <= reset_map();
      summary_r  <= '0;
      s1_valid_r <= 1'b0;
      s1_group_r <= '0;
      s2_valid_r <= 1'b0;
      s2_group_r <= '0;
    end else begin
      bitmap_r   <= bitmap_nxt;
      summary_r  <= summary_nxt;
      s1_valid_r <= launch;
      s1_group_r <= launch_group;
      s2_valid_r <= s1_valid_r;
      s2_group_r <= s1_group_r;
    end
  end

  // READY QUEUE
  // It is reset full of the constant cells just below RESERVED, so the first
  // allocations after reset wait for no search.
  assign o_ready_valid = (rq_count_r != '0);
  assign o_ready_addr  = rq_mem_r[rq_rd_ptr_r];
  assign rq_count_nxt  = rq_count_r + RQ_CNT_W'(hit) - RQ_CNT_W'(i_take);
  assign free_nxt      = free_r + CNT_W'(i_rel_a_valid) + CNT_W'(i_rel_b_valid) - CNT_W'(i_take);
  assign o_free_cells  = free_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < READY_DEPTH; i++) begin
        rq_mem_r[i] <= ADDR_W'(RESERVED - READY_DEPTH + i);
      end
      rq_rd_ptr_r <= '0;
      rq_wr_ptr_r <= '0;
      rq_count_r  <= RQ_CNT_W'(READY_DEPTH);
      free_r      <= CNT_W'(BANK_CELLS - RESERVED + READY_DEPTH);
    end else begin
      if (hit) begin
        rq_mem_r[rq_wr_ptr_r] <= hit_addr;
        rq_wr_ptr_r           <= rq_wr_ptr_r + 1'b1;
      end
      if (i_take) begin
        rq_rd_ptr_r <= rq_rd_ptr_r + 1'b1;
      end
      rq_count_r <= rq_count_nxt;
      free_r     <= free_nxt;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic                rel_a_in_queue;
  logic                rel_b_in_queue;
  logic [RQ_PTR_W-1:0] rq_offset;

  always_comb begin
    rel_a_in_queue = 1'b0;
    rel_b_in_queue = 1'b0;
    rq_offset      = '0;
    for (int i = 0; i < READY_DEPTH; i++) begin
      rq_offset = RQ_PTR_W'(i) - rq_rd_ptr_r;
      if ({1'b0, rq_offset} < rq_count_r) begin
        rel_a_in_queue |= (rq_mem_r[i] == i_rel_a_addr);
        rel_b_in_queue |= (rq_mem_r[i] == i_rel_b_addr);
      end
    end
  end

`ifndef FORMAL
  initial begin
    assert (READY_DEPTH == (1 << RQ_PTR_W) && NUM_GROUPS >= 2 && BANK_CELLS == NUM_GROUPS * GROUP_W)
    else $fatal(1, "gtm_cell_alloc: unsupported size");
  end

  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_ready_valid);
  a_no_queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hit |-> (rq_count_r != RQ_CNT_W'(READY_DEPTH)) || i_take);
  a_rel_a_not_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rel_a_valid |-> !bitmap_r[i_rel_a_addr[ADDR_W-1:BIT_IDX_W]][i_rel_a_addr[BIT_IDX_W-1:0]]
                      && !rel_a_in_queue);
  a_rel_b_not_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rel_b_valid |-> !bitmap_r[i_rel_b_addr[ADDR_W-1:BIT_IDX_W]][i_rel_b_addr[BIT_IDX_W-1:0]]
                      && !rel_b_in_queue);
  a_rel_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rel_a_valid && i_rel_b_valid |-> i_rel_a_addr != i_rel_b_addr);
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(free_r) == $countones(
      bitmap_r
  ) + int'(rq_count_r));
  a_full_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r && $past(
      safe_groups != '0
  ) |-> hit);
`else
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (!i_rel_a_valid || !bitmap_r[i_rel_a_addr[ADDR_W-1:BIT_IDX_W]][i_rel_a_addr[BIT_IDX_W-1:0]]);
      assert (!i_rel_a_valid || !rel_a_in_queue);
      assert (!i_rel_b_valid || !bitmap_r[i_rel_b_addr[ADDR_W-1:BIT_IDX_W]][i_rel_b_addr[BIT_IDX_W-1:0]]);
      assert (!i_rel_b_valid || !rel_b_in_queue);
      assert (!(i_rel_a_valid && i_rel_b_valid) || i_rel_a_addr != i_rel_b_addr);
      assert (!i_take || o_ready_valid);
      assert (int'(free_r) == $countones(bitmap_r) + int'(rq_count_r));
    end
  end
`endif
`endif

endmodule
