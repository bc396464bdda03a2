// Field encoder. Eight lanes turn a group of 16-bit trace cells into one
// 256-bit beat of 32-bit BabyBear or KoalaBear elements, or into two beats of
// 64-bit Goldilocks elements, through a three-stage pipeline that holds every
// stage while the beat register waits. The multiplicity counts go through a
// separate multiply-reduce pipeline that never stalls.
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

  localparam int unsigned NarrowBytes = 4;
  localparam int unsigned WideBytes = 8;
  localparam int unsigned WideCells = GroupCells / 2;

  logic                   koala;
  logic                   goldilocks;
  logic                   montgomery;

  logic                   out_free;
  logic                   last_part;
  logic                   advance;
  logic                   s1_valid;
  logic  [GroupCells-1:0] s1_mask;
  logic                   s2_valid;
  logic                   s2_half;
  logic  [GroupCells-1:0] s2_mask;
  logic                   s3_valid;
  logic  [          31:0] encoded    [GroupCells];
  cell_t                  held       [GroupCells];
  data_t                  next_data;
  strb_t                  next_strb;
  data_t                  beat_data;
  strb_t                  beat_strb;
  logic                   redc_idle;

  assign koala       = cfg.field == FieldKoalaBear;
  assign goldilocks  = cfg.field == FieldGoldilocks;
  assign montgomery  = cfg.encoding == EncMontgomery && !goldilocks;

  // Stage control
  assign out_free    = !s3_valid || beat.ready;
  assign last_part   = !goldilocks || s2_half;
  assign advance     = out_free && (!s2_valid || last_part);

  // Batch stop drops whatever arrives
  assign cells.ready = advance || cfg.stop;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.stop) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s2_half  <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      if (advance) begin
        s1_valid <= cells.valid;
        s2_valid <= s1_valid;
      end
      if (out_free) begin
        s3_valid <= s2_valid;
        if (s2_valid) begin
          s2_half <= goldilocks && !s2_half;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      s1_mask <= cells.mask;
      s2_mask <= s1_mask;
    end
  end

  // Lanes
  for (genvar i = 0; i < GroupCells; i++) begin : g_lane
    gw_fenc_lane u_lane (
        .clk       (clk),
        .advance   (advance),
        .koala     (koala),
        .montgomery(montgomery),
        .value     (cells.cells[i]),
        .encoded   (encoded[i]),
        .held      (held[i])
    );
  end

  // Beat register
  always_comb begin
    next_data = '0;
    next_strb = '0;
    if (goldilocks) begin
      for (int j = 0; j < WideCells; j++) begin
        next_data[64*j+:64]               = 64'(held[WideCells*s2_half+j]);
        next_strb[WideBytes*j+:WideBytes] = {WideBytes{s2_mask[WideCells*s2_half+j]}};
      end
    end else begin
      for (int i = 0; i < GroupCells; i++) begin
        next_data[32*i+:32]                   = encoded[i];
        next_strb[NarrowBytes*i+:NarrowBytes] = {NarrowBytes{s2_mask[i]}};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_free) begin
      beat_data <= next_data;
      beat_strb <= next_strb;
    end
  end

  assign beat.valid = s3_valid;
  assign beat.data = beat_data;
  assign beat.strb = beat_strb;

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

  assign empty = !s1_valid && !s2_valid && !s3_valid && redc_idle;

endmodule
