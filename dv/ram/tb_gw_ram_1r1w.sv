// Random reads and writes of gw_ram_1r1w against a reference array
module tb_gw_ram_1r1w #(
    parameter int unsigned DEPTH       = 32,
    parameter int unsigned WIDTH       = 32,
    parameter bit          FORCE_MACRO = 1'b0,
    parameter int unsigned CYCLES      = 20000,
    parameter int unsigned SEED        = 1
);

  localparam int unsigned AddrWidth = $clog2(DEPTH);

  logic                        clk = 1'b0;
  logic                        we;
  logic        [AddrWidth-1:0] waddr;
  logic        [    WIDTH-1:0] wdata;
  logic                        re;
  logic        [AddrWidth-1:0] raddr;
  logic        [    WIDTH-1:0] rdata;

  logic        [    WIDTH-1:0] model       [DEPTH];
  bit                          written     [DEPTH];
  bit                          check_valid;
  logic        [    WIDTH-1:0] expected;
  int unsigned                 reads;
  int unsigned                 collisions;
  int unsigned                 errors;

  gw_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .FORCE_MACRO(FORCE_MACRO)
  ) dut (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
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

  // Keep the read address near the write address so the two often meet
  initial begin
    void'($urandom(SEED));
    we          = 1'b0;
    waddr       = '0;
    wdata       = '0;
    re          = 1'b0;
    raddr       = '0;
    check_valid = 1'b0;
    reads       = 0;
    collisions  = 0;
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

      we = $urandom_range(1) != 0;
      waddr = AddrWidth'($urandom_range(DEPTH - 1));
      wdata = random_word();
      re = $urandom_range(3) != 0;
      raddr = $urandom_range(1) != 0 ? waddr + AddrWidth'($urandom_range(1)) :
          AddrWidth'($urandom_range(DEPTH - 1));

      // A read of the word being written is undefined, so it is not checked
      if (re && we && raddr == waddr) begin
        collisions++;
      end
      check_valid = re && !(we && raddr == waddr) && written[raddr];
      expected    = model[raddr];
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
      end
    end

    if (errors != 0 || reads < CYCLES / 8 || collisions == 0) begin
      $fatal(1, "gw_ram_1r1w %0dx%0d: %0d errors in %0d reads, %0d collisions", DEPTH, WIDTH,
             errors, reads, collisions);
    end
    $display("gw_ram_1r1w %0dx%0d: %0d reads checked, %0d collisions skipped", DEPTH, WIDTH, reads,
             collisions);
    $finish;
  end

endmodule
