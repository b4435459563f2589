// ============================================================================
// cghn_apb_driver.sv : APB requester with read and write tasks
// ============================================================================

module cghn_apb_driver
  import cghn_pkg::*;
  import cghn_ref_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    output logic                  apb_hn_psel,
    output logic                  apb_hn_penable,
    output logic                  apb_hn_pwrite,
    output logic [APB_ADDR_W-1:0] apb_hn_paddr,
    output logic [APB_DATA_W-1:0] apb_hn_pwdata,
    input  logic [APB_DATA_W-1:0] hn_apb_prdata,
    input  logic                  hn_apb_pready,
    input  logic                  hn_apb_pslverr
);

  localparam int READY_LIMIT = 1000;

  // Cycles the last access waited in its access phase
  int wait_cycles;

  initial begin
    apb_hn_psel    = 1'b0;
    apb_hn_penable = 1'b0;
    apb_hn_pwrite  = 1'b0;
    apb_hn_paddr   = '0;
    apb_hn_pwdata  = '0;
  end

  // Setup phase in the next cycle, then access until pready. An aligned
  // caller is already at a clock edge and gets its setup phase right after.
  task automatic access(input logic write, input logic [APB_ADDR_W-1:0] addr,
                        input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                        output logic slverr, input bit aligned = 1'b0);
    if (!aligned) @(posedge clk);
    apb_hn_psel    <= 1'b1;
    apb_hn_penable <= 1'b0;
    apb_hn_pwrite  <= write;
    apb_hn_paddr   <= addr;
    apb_hn_pwdata  <= wdata;
    @(posedge clk);
    apb_hn_penable <= 1'b1;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      if (hn_apb_pready !== 1'b1) wait_cycles++;
      if (wait_cycles > READY_LIMIT) begin
        ref_model().fail($sformatf("APB access to %h got no pready", addr));
      end
    end while (hn_apb_pready !== 1'b1);
    rdata  = hn_apb_prdata;
    slverr = hn_apb_pslverr;
    if (!write && $isunknown(rdata)) begin
      ref_model().fail($sformatf("APB read of %h returned unknown bits %h", addr, rdata));
    end
    apb_hn_psel    <= 1'b0;
    apb_hn_penable <= 1'b0;
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                      output logic slverr, input bit aligned = 1'b0);
    access(1'b0, addr, '0, data, slverr, aligned);
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                       output logic slverr);
    logic [APB_DATA_W-1:0] unused;
    access(1'b1, addr, data, unused, slverr);
  endtask

endmodule
