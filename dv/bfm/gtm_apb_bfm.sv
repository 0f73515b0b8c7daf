// APB4 master with read and write tasks that check PSLVERR.
module gtm_apb_bfm
  import gtm_pkg::*;
  import gtm_tb_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  output logic                  o_psel,
  output logic                  o_penable,
  output logic                  o_pwrite,
  output logic [APB_ADDR_W-1:0] o_paddr,
  output logic [APB_DATA_W-1:0] o_pwdata,
  output logic [3:0]            o_pstrb,
  input  logic [APB_DATA_W-1:0] i_prdata,
  input  logic                  i_pready,
  input  logic                  i_pslverr
);

  localparam int TIMEOUT_CYCLES = 64;

  longint accesses = 0;
  bit     trace = 1'b0;
  int     idle_cycles = 1;  // idle cycles between transfers, 0 for back-to-back
  bit     busy = 1'b0;

  initial begin
    trace     = $test$plusargs("APB_TRACE");
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_paddr   = '0;
    o_pwdata  = '0;
    o_pstrb   = '0;
  end

  // Accesses are queued and run one at a time by a single process, so the
  // tasks stay small where they are called.
  typedef struct {
    logic                  write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] wdata;
    logic [3:0]            strb;
    bit                    posted;      // checked here, nobody waits for it
    bit                    expect_err;
  } request_t;

  request_t              req_q[$];
  logic [APB_DATA_W-1:0] rdata_of[longint];
  logic                  slverr_of[longint];
  longint                issued = 0;
  int                    last_waits = 0;       // wait states of the last transfer
  int                    min_waits = 1 << 30;  // over every transfer since the last clear
  int                    max_waits = 0;
  longint                last_access_cycle = 0;  // first access cycle of the last transfer
  longint                last_ready_cycle = 0;   // cycle in which PREADY was high
  longint                completed = 0;
  event                  request_event;

  initial begin
    forever begin
      request_t req;
      int       waited;
      if (req_q.size() == 0) @(request_event);
      req = req_q.pop_front();
      busy = 1'b1;
      o_psel    <= 1'b1;
      o_penable <= 1'b0;
      o_pwrite  <= req.write;
      o_paddr   <= req.addr;
      o_pwdata  <= req.write ? req.wdata : '0;
      o_pstrb   <= req.write ? req.strb : 4'h0;
      @(posedge i_clk);
      o_penable <= 1'b1;
      waited = 0;
      last_access_cycle = now + 1;
      do begin
        @(posedge i_clk);
        waited++;
        if (waited > TIMEOUT_CYCLES) begin
          tb_error($sformatf("apb: no PREADY for address %h", req.addr));
          break;
        end
      end while (!i_pready);
      last_ready_cycle = now;
      last_waits = waited - 1;
      if (last_waits < min_waits) min_waits = last_waits;
      if (last_waits > max_waits) max_waits = last_waits;
      if (req.posted) begin
        if (i_pslverr !== req.expect_err)
          tb_error($sformatf("apb: write %h to %h gave PSLVERR %b, expected %b", req.wdata, req.addr,
                             i_pslverr, req.expect_err));
      end else begin
        rdata_of[completed]  = i_prdata;
        slverr_of[completed] = i_pslverr;
      end
      // A back-to-back transfer keeps PSEL high into its setup phase, so PSEL
      // is not dropped here and raised again in the same time step.
      o_penable <= 1'b0;
      if (idle_cycles > 0 || req_q.size() == 0) begin
        o_psel   <= 1'b0;
        o_pwrite <= 1'b0;
      end
      repeat (idle_cycles) @(posedge i_clk);
      if (trace)
        $display("[%0d] apb %s %h data %h pslverr %b after %0d cycles", now, req.write ? "write" : "read",
                 req.addr, req.write ? req.wdata : i_prdata, i_pslverr, waited);
      accesses++;
      completed++;
      busy = 1'b0;
    end
  end

  // Queues an access and waits for it. A call right after a clock edge puts the
  // setup phase in the following cycle.
  task automatic access(input logic write, input logic [APB_ADDR_W-1:0] addr,
                        input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                        output logic slverr, input logic [3:0] strb = 4'hF);
    request_t req;
    longint   id = issued;
    req.write = write;
    req.addr  = addr;
    req.wdata = wdata;
    req.strb  = strb;
    req.posted = 1'b0;
    req.expect_err = 1'b0;
    issued++;
    req_q.push_back(req);
    -> request_event;
    while (completed <= id) @(posedge i_clk);
    rdata  = rdata_of[id];
    slverr = slverr_of[id];
    rdata_of.delete(id);
    slverr_of.delete(id);
  endtask

  // Queues a write without waiting. The response is checked when it comes.
  function automatic void post_write(input logic [APB_ADDR_W-1:0] addr,
                                     input logic [APB_DATA_W-1:0] data, input bit expect_err = 1'b0);
    request_t req;
    req.write = 1'b1;
    req.addr  = addr;
    req.wdata = data;
    req.strb  = 4'hF;
    req.posted = 1'b1;
    req.expect_err = expect_err;
    issued++;
    req_q.push_back(req);
    -> request_event;
  endfunction

  // Waits until every queued access has completed
  task automatic sync();
    while (completed < issued) @(posedge i_clk);
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                       input bit expect_err = 1'b0, input logic [3:0] strb = 4'hF);
    logic [APB_DATA_W-1:0] unused;
    logic                  slverr;
    access(1'b1, addr, data, unused, slverr, strb);
    if (slverr !== expect_err)
      tb_error($sformatf("apb: write %h to %h gave PSLVERR %b, expected %b", data, addr, slverr,
                         expect_err));
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                      input bit expect_err = 1'b0);
    logic slverr;
    access(1'b0, addr, '0, data, slverr);
    if (slverr !== expect_err)
      tb_error($sformatf("apb: read of %h gave PSLVERR %b, expected %b", addr, slverr, expect_err));
    if (!expect_err && $isunknown(data)) tb_error($sformatf("apb: read of %h returned X", addr));
  endtask

endmodule
