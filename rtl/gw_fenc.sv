// Field encoder. Eight lanes turn a group of 16-bit trace cells into one
// 256-bit beat of 32-bit BabyBear or KoalaBear elements in the same cycle, and
// the beat register is the only stage. A Goldilocks group leaves as two beats
// of 64-bit elements, so it stays on offer until its second half is loaded.
// The multiplicity counts go through a separate multiply-reduce pipeline that
// never stalls.
module gw_fenc
  import gw_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
           gw_cfg_if.dst       cfg,
           gw_cell_if.dst      cells,
           gw_wsrc_if.data_src beat,
           gw_redc_if.dst      redc,
    output logic               empty
);

  localparam int unsigned ElementW = 32;
  localparam int unsigned NarrowBytes = 4;
  localparam int unsigned WideCells = GroupCells / 2;

  // Every element is below 2^31, so bit 31 of each is never stored
  typedef logic [ElementW-2:0] element_t;

  logic                      koala;
  logic                      goldilocks;
  logic                      montgomery;

  logic                      out_free;
  logic                      last_part;
  logic                      beat_valid;
  logic                      second_half;
  element_t                  encoded     [GroupCells];
  element_t                  next_data   [GroupCells];
  logic     [GroupCells-1:0] next_strb;
  element_t                  beat_data   [GroupCells];
  logic     [GroupCells-1:0] beat_strb;
  logic                      redc_idle;

  assign koala       = cfg.field == FieldKoalaBear;
  assign goldilocks  = cfg.field == FieldGoldilocks;
  assign montgomery  = cfg.encoding == EncMontgomery && !goldilocks;

  // Beat control
  assign out_free    = !beat_valid || beat.ready;
  assign last_part   = !goldilocks || second_half;

  // Batch stop drops whatever arrives
  assign cells.ready = (out_free && last_part) || cfg.stop;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      beat_valid  <= 1'b0;
      second_half <= 1'b0;
    end else if (out_free) begin
      beat_valid <= cells.valid;
      if (cells.valid && goldilocks) begin
        second_half <= !second_half;
      end
    end
  end

  // Lanes
  for (genvar i = 0; i < GroupCells; i++) begin : g_lane
    gw_fenc_lane u_lane (
        .koala     (koala),
        .montgomery(montgomery),
        .value     (cells.cells[i]),
        .encoded   (encoded[i])
    );
  end

  // Beat register, with a Goldilocks cell in the even lanes and zeros in the
  // odd lanes above it
  always_comb begin
    for (int i = 0; i < GroupCells; i++) begin
      if (goldilocks) begin
        next_data[i] = (i % 2 == 0) ? element_t'(cells.cells[WideCells*second_half+i/2]) : '0;
        next_strb[i] = cells.mask[WideCells*second_half+i/2];
      end else begin
        next_data[i] = encoded[i];
        next_strb[i] = cells.mask[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_free) begin
      beat_data <= next_data;
      beat_strb <= next_strb;
    end
  end

  assign beat.valid = beat_valid;

  always_comb begin
    for (int i = 0; i < GroupCells; i++) begin
      beat.data[ElementW*i+:ElementW]       = {1'b0, beat_data[i]};
      beat.strb[NarrowBytes*i+:NarrowBytes] = {NarrowBytes{beat_strb[i]}};
    end
  end

  // Count encoding
  assign redc.req_ready = 1'b1;

  gw_fenc_redc u_redc (
      .clk      (clk),
      .rst_n    (rst_n),
      .koala    (koala),
      .in_valid (redc.req_valid),
      .in_value (redc.req_value),
      .in_tag   (redc.req_tag),
      .out_valid(redc.rsp_valid),
      .out_value(redc.rsp_value),
      .out_tag  (redc.rsp_tag),
      .idle     (redc_idle)
  );

  assign empty = !beat_valid && redc_idle;

endmodule
