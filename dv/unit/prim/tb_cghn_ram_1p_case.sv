// ============================================================================
// tb_cghn_ram_1p_case.sv : one size of the one-port RAM test
// ============================================================================

module tb_cghn_ram_1p_case #(
    parameter int unsigned DEPTH      = 512,
    parameter int unsigned WIDTH      = 256,
    parameter int unsigned OPERATIONS = 4000
) (
    input  logic clk,
    input  logic rst_n,
    output logic case_done,
    output int   case_errors
);

  localparam int unsigned ADDR_WIDTH = $clog2(DEPTH);
  localparam int unsigned RANDOM_WORDS = (WIDTH + 31) / 32;
  localparam int unsigned HOT_ADDRESSES = 8;

  logic                  ram_en;
  logic                  ram_we;
  logic [ADDR_WIDTH-1:0] ram_addr;
  logic [     WIDTH-1:0] ram_wdata;
  logic [     WIDTH-1:0] ram_rdata;
  logic [     WIDTH-1:0] model     [DEPTH];

  cghn_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk      (clk),
      .rst_n    (rst_n),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int i = 0; i < RANDOM_WORDS; i++) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // One operation per cycle; the read result is checked a cycle later.
  task automatic operate(input logic enable, input logic write, input int unsigned address,
                         input logic [WIDTH-1:0] data);
    ram_en    = enable;
    ram_we    = write;
    ram_addr  = ADDR_WIDTH'(address);
    ram_wdata = data;
    @(negedge clk);
    if (enable && !write && ram_rdata !== model[address]) begin
      case_errors++;
      if (case_errors <= 10) begin
        $error("ram_1p %0dx%0d: address %0d read %h, expected %h", DEPTH, WIDTH, address,
               ram_rdata, model[address]);
      end
    end
    if (enable && write) begin
      model[address] = data;
    end
  endtask

  initial begin
    int unsigned address;
    case_done   = 1'b0;
    case_errors = 0;
    ram_en      = 1'b0;
    ram_we      = 1'b0;
    ram_addr    = '0;
    ram_wdata   = '0;
    wait (rst_n);
    @(negedge clk);

    // Fill and read back
    for (int unsigned a = 0; a < DEPTH; a++) begin
      operate(1'b1, 1'b1, a, random_word());
    end
    for (int unsigned a = 0; a < DEPTH; a++) begin
      operate(1'b1, 1'b0, a, random_word());
    end

    // Clear and read back
    for (int unsigned a = 0; a < DEPTH; a++) begin
      operate(1'b1, 1'b1, a, '0);
    end
    for (int unsigned a = 0; a < DEPTH; a++) begin
      operate(1'b1, 1'b0, a, random_word());
    end

    // Random traffic, half of it on a few hot addresses
    for (int unsigned n = 0; n < OPERATIONS; n++) begin
      address = ($urandom_range(1) == 0) ? $urandom_range(HOT_ADDRESSES - 1) :
          $urandom_range(DEPTH - 1);
      operate(($urandom_range(3) != 0), ($urandom_range(1) == 0), address, ($urandom_range(3
              ) == 0) ? '0 : random_word());
    end

    ram_en    = 1'b0;
    case_done = 1'b1;
  end

endmodule
