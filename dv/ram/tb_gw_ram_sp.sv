// Random reads and writes of gw_ram_sp against a reference array
module tb_gw_ram_sp #(
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned CYCLES = 20000,
    parameter int unsigned SEED   = 1
);

  localparam int unsigned AddrWidth = $clog2(DEPTH);

  logic                        clk = 1'b0;
  logic                        ce;
  logic                        we;
  logic        [AddrWidth-1:0] addr;
  logic        [    WIDTH-1:0] wdata;
  logic        [    WIDTH-1:0] rdata;

  logic        [    WIDTH-1:0] model       [DEPTH];
  bit                          written     [DEPTH];
  bit                          check_valid;
  logic        [    WIDTH-1:0] expected;
  int unsigned                 reads;
  int unsigned                 errors;

  gw_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  always #5 clk = ~clk;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Drive on the falling edge and check each read one cycle later
  initial begin
    void'($urandom(SEED));
    ce          = 1'b0;
    we          = 1'b0;
    addr        = '0;
    wdata       = '0;
    check_valid = 1'b0;
    reads       = 0;
    errors      = 0;

    repeat (CYCLES) begin
      @(negedge clk);
      if (check_valid) begin
        reads++;
        if (rdata !== expected) begin
          errors++;
          if (errors <= 10) begin
            $display("mismatch: got %h, expected %h", rdata, expected);
          end
        end
      end

      ce    = $urandom_range(3) != 0;
      we    = $urandom_range(1) != 0;
      addr  = AddrWidth'($urandom_range(DEPTH - 1));
      wdata = random_word();

      check_valid = ce && !we && written[addr];
      expected    = model[addr];
      if (ce && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end
    end

    if (errors != 0 || reads < CYCLES / 8) begin
      $fatal(1, "gw_ram_sp %0dx%0d: %0d errors in %0d reads", DEPTH, WIDTH, errors, reads);
    end
    $display("gw_ram_sp %0dx%0d: %0d reads checked", DEPTH, WIDTH, reads);
    $finish;
  end

endmodule
