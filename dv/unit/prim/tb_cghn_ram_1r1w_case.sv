// ============================================================================
// tb_cghn_ram_1r1w_case.sv : one size of the 1R1W RAM test
// ============================================================================

module tb_cghn_ram_1r1w_case #(
    parameter int unsigned DEPTH      = 64,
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
  localparam int unsigned HOT_ADDRESSES = 4;

  logic                  ram_we;
  logic [ADDR_WIDTH-1:0] ram_waddr;
  logic [     WIDTH-1:0] ram_wdata;
  logic                  ram_re;
  logic [ADDR_WIDTH-1:0] ram_raddr;
  logic [     WIDTH-1:0] ram_rdata;
  logic [     WIDTH-1:0] model     [DEPTH];

  cghn_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk      (clk),
      .rst_n    (rst_n),
      .ram_we   (ram_we),
      .ram_waddr(ram_waddr),
      .ram_wdata(ram_wdata),
      .ram_re   (ram_re),
      .ram_raddr(ram_raddr),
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

  function automatic int unsigned random_address();
    return ($urandom_range(1) == 0) ? $urandom_range(HOT_ADDRESSES - 1) : $urandom_range(DEPTH - 1);
  endfunction

  // A read of the word written in the same cycle expects the old word.
  task automatic operate(input logic write, input int unsigned write_address,
                         input logic [WIDTH-1:0] data, input logic read,
                         input int unsigned read_address);
    ram_we    = write;
    ram_waddr = ADDR_WIDTH'(write_address);
    ram_wdata = data;
    ram_re    = read;
    ram_raddr = ADDR_WIDTH'(read_address);
    @(negedge clk);
    if (read && ram_rdata !== model[read_address]) begin
      case_errors++;
      if (case_errors <= 10) begin
        $error("ram_1r1w %0dx%0d: address %0d read %h, expected %h", DEPTH, WIDTH, read_address,
               ram_rdata, model[read_address]);
      end
    end
    if (write) begin
      model[write_address] = data;
    end
  endtask

  initial begin
    int unsigned write_address;
    int unsigned read_address;
    case_done   = 1'b0;
    case_errors = 0;
    ram_we      = 1'b0;
    ram_waddr   = '0;
    ram_wdata   = '0;
    ram_re      = 1'b0;
    ram_raddr   = '0;
    wait (rst_n);
    @(negedge clk);

    // Fill, then clear while reading each word back the cycle after
    for (int unsigned a = 0; a < DEPTH; a++) begin
      operate(1'b1, a, random_word(), 1'b0, 0);
    end
    for (int unsigned a = 0; a <= DEPTH; a++) begin
      operate((a < DEPTH), a, '0, (a > 0), a - 1);
    end
    for (int unsigned a = 0; a < DEPTH; a++) begin
      operate(1'b0, 0, '0, 1'b1, a);
    end

    // Random traffic with a quarter of the reads on the word being written
    for (int unsigned n = 0; n < OPERATIONS; n++) begin
      write_address = random_address();
      read_address  = ($urandom_range(3) == 0) ? write_address : random_address();
      operate(($urandom_range(1) == 0), write_address, ($urandom_range(3
              ) == 0) ? '0 : random_word(), ($urandom_range(3) != 0), read_address);
    end

    ram_we    = 1'b0;
    ram_re    = 1'b0;
    case_done = 1'b1;
  end

endmodule
