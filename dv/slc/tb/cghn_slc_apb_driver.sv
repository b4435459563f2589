// ============================================================================
// cghn_slc_apb_driver.sv : APB requester of the slice registers
// ============================================================================

module cghn_slc_apb_driver
  import cghn_slc_pkg::*;
  import cghn_slc_ref_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    output logic                  apb_slc_psel,
    output logic                  apb_slc_penable,
    output logic                  apb_slc_pwrite,
    output logic [APB_ADDR_W-1:0] apb_slc_paddr,
    output logic [APB_DATA_W-1:0] apb_slc_pwdata,
    input  logic [APB_DATA_W-1:0] slc_apb_prdata,
    input  logic                  slc_apb_pready,
    input  logic                  slc_apb_pslverr
);

  localparam int READY_LIMIT = 1000;

  // Access phases that waited for pready
  int wait_cycles;
  int total_waits;

  initial begin
    apb_slc_psel    = 1'b0;
    apb_slc_penable = 1'b0;
    apb_slc_pwrite  = 1'b0;
    apb_slc_paddr   = '0;
    apb_slc_pwdata  = '0;
  end

  task automatic access(input logic write, input logic [APB_ADDR_W-1:0] addr,
                        input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                        output logic slverr);
    @(posedge clk);
    apb_slc_psel    <= 1'b1;
    apb_slc_penable <= 1'b0;
    apb_slc_pwrite  <= write;
    apb_slc_paddr   <= addr;
    apb_slc_pwdata  <= wdata;
    @(posedge clk);
    apb_slc_penable <= 1'b1;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      if (slc_apb_pready !== 1'b1) wait_cycles++;
      if (wait_cycles > READY_LIMIT) begin
        ref_model().fail($sformatf("APB access to %h got no pready", addr));
        break;
      end
    end while (slc_apb_pready !== 1'b1);
    total_waits += wait_cycles;
    rdata  = slc_apb_prdata;
    slverr = slc_apb_pslverr;
    if (!write && $isunknown(rdata)) begin
      ref_model().fail($sformatf("APB read of %h returned unknown bits %h", addr, rdata));
    end
    if ($isunknown(slverr)) ref_model().fail($sformatf("APB access to %h: pslverr unknown", addr));
    apb_slc_psel    <= 1'b0;
    apb_slc_penable <= 1'b0;
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                      output logic slverr);
    access(1'b0, addr, '0, data, slverr);
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                       output logic slverr);
    logic [APB_DATA_W-1:0] unused;
    access(1'b1, addr, data, unused, slverr);
  endtask

endmodule
