// =============================================================================
// sgof_grad_chk.sv : first-pass head, credit and beat count assertions
// =============================================================================

module sgof_grad_chk
  import sgof_pkg::*;
#(
    parameter int unsigned MAX_WIDTH  = DefaultMaxWidth,
    parameter int unsigned NUM_STAGES = DefaultNumStages,
    parameter int unsigned StGrad     = 4,
    parameter int unsigned StSum      = 7
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 start,
    input logic                 flush,
    input pass_cfg_t            cfg,
    input logic                 i1_valid,
    input logic                 i1_ready,
    input logic                 i1_eol,
    input logic                 i1_eof,
    input logic                 warp_valid,
    input logic                 warp_ready,
    input logic                 rec_valid,
    input logic                 rec_ready,
    input logic                 out_valid,
    input beat_t                out_beat,
    input logic                 flow_credit_ok,
    input logic                 rec_credit_ok,
    input logic                 flow_credit_take,
    input logic                 rec_credit_take,
    input logic                 head_run,
    input logic                 pixels_done,
    input logic                 pad_beat,
    input logic      [DimW-1:0] in_x,
    input logic      [DimW-1:0] in_y,
    input logic                 recip_valid,

    // Enables of the RAMs and multiplier operand registers
    input logic terms_valid,
    input logic terms_pad,
    input logic recip_in,
    input logic sample_row_en,
    input logic sample_row_we,
    input logic flow_row_en,
    input logic flow_row_we,
    input logic product_operand_en,
    input logic seed_operand_en,
    input logic newton_operand_en,

    // Multiplier operand registers
    input grad_t                    ex_operand,
    input grad_t                    ey_operand,
    input flow_word_t               flow_operand,
    input logic       [       15:0] mant_operand,
    input logic       [       11:0] seed_operand,
    input logic       [       11:0] newton_seed_operand,
    input logic       [       16:0] corr_operand
);

  // ---------------------------------------------------------------------------
  // Pass totals
  // ---------------------------------------------------------------------------
  int unsigned width;
  int unsigned height;
  int unsigned pixels;
  int unsigned units;
  int unsigned head_pad_total;
  int unsigned out_pad_total;
  int unsigned flow_first;
  int unsigned rec_first;
  logic        records_on;

  assign width          = int'(cfg.width);
  assign height         = int'(cfg.height);
  assign pixels         = width * height;
  assign units          = 1 + int'(cfg.active_stages);
  assign head_pad_total = units * (width + 1);
  assign out_pad_total  = int'(cfg.active_stages) * (width + 1);
  assign flow_first     = units * (width + 1);
  assign rec_first      = width + 1;
  assign records_on     = cfg.write_records;

  // Counts since the pass start
  int unsigned head_pixels;
  int unsigned head_pads;
  int unsigned head_beats;
  int unsigned flow_takes;
  int unsigned rec_takes;
  int unsigned rec_writes;
  int unsigned out_reals;
  int unsigned out_pads;
  logic        beat;

  assign beat = i1_ready || pad_beat;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start || flush) begin
      head_pixels <= 0;
      head_pads   <= 0;
      head_beats  <= 0;
      flow_takes  <= 0;
      rec_takes   <= 0;
      rec_writes  <= 0;
      out_reals   <= 0;
      out_pads    <= 0;
    end else begin
      head_pixels <= head_pixels + int'(i1_ready);
      head_pads   <= head_pads + int'(pad_beat);
      head_beats  <= head_beats + int'(beat);
      flow_takes  <= flow_takes + int'(flow_credit_take);
      rec_takes   <= rec_takes + int'(rec_credit_take);
      rec_writes  <= rec_writes + int'(rec_valid);
      out_reals   <= out_reals + int'(out_valid && !out_beat.pad);
      out_pads    <= out_pads + int'(out_valid && out_beat.pad);
    end
  end

  // Credit need of the next head beat
  logic flow_window;
  logic rec_window;
  logic credit_clear;

  assign flow_window  = (head_beats >= flow_first) && (head_beats < flow_first + pixels);
  assign rec_window   = records_on && (head_beats >= rec_first) && (head_beats < rec_first + pixels);
  assign credit_clear = (!flow_window || flow_credit_ok) && (!rec_window || rec_credit_ok);

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  a_cfg_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start && cfg.kind == PassFirst |-> width >= 3 && width <= MAX_WIDTH && height >= 1
      && int'(cfg.active_stages) <= NUM_STAGES);

  // ---------------------------------------------------------------------------
  // Head
  // ---------------------------------------------------------------------------
  a_idle_outside_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg.kind != PassFirst |-> !i1_ready && !warp_ready && !pad_beat && !flow_credit_take
      && !rec_credit_take && !rec_valid);

  a_admit_with_inputs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) i1_ready |-> i1_valid && warp_valid);

  a_pop_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni) i1_ready == warp_ready);

  a_one_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(i1_ready && pad_beat));

  a_raster_eol :
  assert property (@(posedge clk_i) disable iff (!rst_ni) i1_ready |-> i1_eol == (int'(in_x) == width - 1));

  a_raster_eof :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      i1_ready |-> i1_eof == (int'(in_x) == width - 1 && int'(in_y) == height - 1));

  a_pixel_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || start || flush)
      i1_ready |-> head_pixels < pixels);

  a_pads_after_pixels :
  assert property (@(posedge clk_i) disable iff (!rst_ni || start || flush)
      pad_beat |-> head_pixels == pixels);

  a_pad_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || start || flush)
      pad_beat |-> head_pads < head_pad_total);

  // The head must not stall a beat that has its inputs and credit
  a_pixel_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni || start || flush)
      head_run && !pixels_done && i1_valid && warp_valid && credit_clear |-> i1_ready);

  a_pad_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni || start || flush)
      head_run && pixels_done && credit_clear |-> pad_beat);

  // ---------------------------------------------------------------------------
  // Credit
  // ---------------------------------------------------------------------------
  a_flow_take_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flow_credit_take |-> flow_credit_ok);

  a_rec_take_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_credit_take |-> rec_credit_ok);

  a_flow_take_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni || start || flush)
      cfg.kind == PassFirst |-> flow_credit_take == (beat && flow_window));

  a_rec_take_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni || start || flush)
      cfg.kind == PassFirst |-> rec_credit_take == (beat && rec_window));

  // A record reaches W1 only against a credit taken for it
  a_rec_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || start || flush)
      rec_valid |-> rec_takes > rec_writes);

  // The cycle after a reset looks back into it, so the look-back waits a cycle
  a_pass_end_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) && $fell(
      head_run
  ) && !$past(
      flush
  ) && !$past(
      start
  ) |-> head_pads == head_pad_total && flow_takes == pixels && rec_takes == (records_on ? pixels : 0));

  // ---------------------------------------------------------------------------
  // Output beats
  // ---------------------------------------------------------------------------
  a_out_real_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || start || flush)
      out_valid && !out_beat.pad |-> out_reals < pixels);

  a_out_pads_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni || start || flush)
      out_valid && out_beat.pad |-> out_reals == pixels && out_pads < out_pad_total);

  a_out_behind_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni || start || flush)
      out_valid |-> head_beats > out_reals + out_pads + width + 1);

  a_rec_on_real :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid == (out_valid && !out_beat.pad && cfg.kind == PassFirst && records_on));

  // A first pass that was not flushed has emitted every pixel and written
  // every record by the next start. The totals are kept from its own start,
  // since cfg changes first.
  logic        first_open;
  int unsigned open_pixels;
  int unsigned open_records;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush) begin
      first_open   <= 1'b0;
      open_pixels  <= 0;
      open_records <= 0;
    end else if (start) begin
      first_open   <= (cfg.kind == PassFirst);
      open_pixels  <= pixels;
      open_records <= records_on ? pixels : 0;
    end
  end

  a_pass_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
      start && first_open |-> out_reals == open_pixels && rec_writes == open_records
      && flow_takes == open_pixels && rec_takes == open_records);

  a_recip_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) recip_valid == (out_valid && !out_beat.pad));

  a_record_no_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid |-> rec_ready);

  // ---------------------------------------------------------------------------
  // Idle enables
  // ---------------------------------------------------------------------------
  // Head beat n reaches the row RAMs one cycle later. Beats up to W*H+W push
  // out real pixels, and a write stores the pair (n-1, n).
  logic        window_beat;
  int unsigned window_index;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush) begin
      window_beat <= 1'b0;
    end else begin
      window_beat <= beat;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start || flush) begin
      window_index <= 0;
    end else if (window_beat) begin
      window_index <= window_index + 1;
    end
  end

  a_sample_row_en_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sample_row_en |-> window_beat && window_index <= pixels + width);

  a_sample_row_en_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sample_row_en && sample_row_we |-> window_index <= pixels);

  a_sample_row_en_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sample_row_en |-> cfg.kind == PassFirst);

  a_flow_row_en_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flow_row_en |-> window_beat && window_index <= pixels + width);

  a_flow_row_en_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flow_row_en && flow_row_we |-> window_index <= pixels);

  a_flow_row_en_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flow_row_en |-> cfg.kind == PassFirst);

  // Real pixels in the terms pipeline, by age. An operand register of stage k
  // loads the pixel of age k-1.
  localparam int unsigned Ages = StSum + 5;

  logic            real_in;
  logic [Ages-1:1] real_held;
  logic [Ages-1:0] real_age;

  assign real_in  = terms_valid && !terms_pad;
  assign real_age = {real_held, real_in};

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush) begin
      real_held <= '0;
    end else begin
      real_held <= real_age[Ages-2:0];
    end
  end

  // Stage numbers of the terms pipeline, checked here by the reciprocal input
  a_recip_in_pixel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) recip_in == real_age[StSum]);

  // Ex, Ey and the flow word load together as the operands of the products
  a_product_operand_en_pixel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) product_operand_en |-> real_age[StGrad-1]);

  a_product_operand_en_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) product_operand_en |-> cfg.kind == PassFirst);

  // Reciprocal stage 3 holds the operands of the seed product, stage 5 those
  // of the Newton product.
  a_seed_operand_en_pixel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seed_operand_en |-> real_age[StSum+2]);

  a_seed_operand_en_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seed_operand_en |-> cfg.kind == PassFirst);

  a_newton_operand_en_pixel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) newton_operand_en |-> real_age[StSum+4]);

  a_newton_operand_en_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) newton_operand_en |-> cfg.kind == PassFirst);

  // Operand registers hold while no real pixel reaches them
  a_product_operands_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !real_age[StGrad-1] |=> $stable(ex_operand) && $stable(ey_operand) && $stable(flow_operand));

  a_seed_operands_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !real_age[StSum+2] |=> $stable(mant_operand) && $stable(seed_operand));

  a_newton_operands_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !real_age[StSum+4] |=> $stable(newton_seed_operand) && $stable(corr_operand));

endmodule

bind sgof_grad sgof_grad_chk #(
    .MAX_WIDTH (MAX_WIDTH),
    .NUM_STAGES(NUM_STAGES)
) u_sgof_grad_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .start           (pass_q.start),
    .flush           (pass_q.flush),
    .cfg             (pass_q.cfg),
    .i1_valid        (i1_q.valid),
    .i1_ready        (i1_q.ready),
    .i1_eol          (i1_q.eol),
    .i1_eof          (i1_q.eof),
    .warp_valid      (warp_q.valid),
    .warp_ready      (warp_q.ready),
    .rec_valid       (rec_valid),
    .rec_ready       (rec.ready),
    .out_valid       (out.valid),
    .out_beat        (out.beat),
    .flow_credit_ok  (flow_credit_ok),
    .rec_credit_ok   (rec_credit_ok),
    .flow_credit_take(flow_credit_take),
    .rec_credit_take (rec_credit_take),
    .head_run        (head_run),
    .pixels_done     (pixels_done),
    .pad_beat        (pad_beat),
    .in_x            (in_x),
    .in_y            (in_y),
    .recip_valid     (u_terms.recip_valid),

    .terms_valid      (u_terms.valid_i),
    .terms_pad        (u_terms.pad_i),
    .sample_row_en    (u_sample_row.en_i),
    .sample_row_we    (u_sample_row.we_i),
    .flow_row_en      (u_flow_row.en_i),
    .flow_row_we      (u_flow_row.we_i),
    .recip_in          (u_terms.u_recip.valid_i),
    .product_operand_en(u_terms.operand_load),
    .seed_operand_en   (u_terms.u_recip.seed_load),
    .newton_operand_en (u_terms.u_recip.newton_load),

    .ex_operand         (u_terms.ex_4),
    .ey_operand         (u_terms.ey_4),
    .flow_operand       (u_terms.operand_flow),
    .mant_operand       (u_terms.u_recip.mant_3),
    .seed_operand       (u_terms.u_recip.seed_3),
    .newton_seed_operand(u_terms.u_recip.seed_5),
    .corr_operand       (u_terms.u_recip.corr_5)
);
