// =============================================================================
// tb_iter_ref_pkg.sv : Jacobi reference, scenes and random source
// =============================================================================

// The reference mixes int and longint on purpose, all arithmetic is 64-bit
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off DECLFILENAME */
package tb_iter_ref_pkg;

  // ---------------------------------------------------------------------------
  // Random source
  // ---------------------------------------------------------------------------
  // xorshift64*, so runs repeat across simulators
  class tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = (seed == 0) ? 64'h9e37_79b9_7f4a_7c15 : seed;
    endfunction

    function longint unsigned next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    // Uniform in lo..hi
    function int range(int lo, int hi);
      longint unsigned span;
      span = longint'(hi) - longint'(lo) + 1;
      return lo + int'(next() % span);
    endfunction

    // True with probability percent / 100
    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction
  endclass

  // FNV-1a of a readable seed name
  function automatic longint unsigned seed_of(string name);
    longint unsigned hash;
    hash = 64'hcbf2_9ce4_8422_2325;
    for (int i = 0; i < name.len(); i++) begin
      hash = (hash ^ longint'(name[i])) * 64'h0000_0100_0000_01b3;
    end
    return hash;
  endfunction

  // ---------------------------------------------------------------------------
  // Integer helpers of the algorithm
  // ---------------------------------------------------------------------------
  function automatic longint sat(longint value, int bits);
    longint hi;
    longint lo;
    hi = (64'sd1 <<< (bits - 1)) - 1;
    lo = -(64'sd1 <<< (bits - 1));
    if (value > hi) return hi;
    if (value < lo) return lo;
    return value;
  endfunction

  function automatic longint rnd(longint value, int shift);
    return (value + (64'sd1 <<< (shift - 1))) >>> shift;
  endfunction

  function automatic int clamp(int value, int lo, int hi);
    if (value < lo) return lo;
    if (value > hi) return hi;
    return value;
  endfunction

  function automatic int bayer(int row, int col);
    int table_values[16] = '{0, 8, 2, 10, 12, 4, 14, 6, 3, 11, 1, 9, 15, 7, 13, 5};
    return table_values[row*4+col];
  endfunction

  function automatic longint field(logic [63:0] rec, int lsb, int width, bit is_signed);
    longint value;
    value = longint'((rec >> lsb) & ((64'd1 << width) - 1));
    if (is_signed && value[width-1]) begin
      value = value - (64'sd1 <<< width);
    end
    return value;
  endfunction

  function automatic logic [63:0] pack_record(longint ex, longint ey, longint c, longint m, longint e);
    logic [63:0] rec;
    rec[12:0]  = 13'(ex);
    rec[25:13] = 13'(ey);
    rec[48:26] = 23'(c);
    rec[58:49] = 10'(m);
    rec[63:59] = 5'(e);
    return rec;
  endfunction

  // ---------------------------------------------------------------------------
  // Invariant terms (algorithm section 3.4), used only to build records
  // ---------------------------------------------------------------------------
  function automatic void recip(longint denom, output longint e, output longint m);
    longint norm;
    longint index;
    longint mant_q;
    longint y0;
    longint prod;
    longint diff;
    longint y1;
    longint s;
    e = 0;
    for (int bit_index = 0; bit_index < 26; bit_index++) begin
      if (denom[bit_index]) e = bit_index;
    end
    norm   = denom << (25 - e);
    index  = (norm >> 19) & 63;
    mant_q = (norm >> 10) & 16'hffff;
    y0     = ((64'sd1 <<< 20) + (129 + 2 * index)) / (2 * (129 + 2 * index));
    prod   = mant_q * y0;
    diff   = ((64'sd1 <<< 28) - prod) >>> 11;
    y1     = y0 * diff;
    s      = (y1 + (64'sd1 <<< 16)) >>> 17;
    s      = (s < 1024) ? 1024 : ((s > 2047) ? 2047 : s);
    m      = s - 1024;
  endfunction

  function automatic logic [63:0] make_record(longint ex, longint ey, longint et, longint wu, longint wv,
                                              longint alpha2);
    longint c;
    longint e;
    longint m;
    c = sat(rnd(128 * et - ex * wu - ey * wv, 6), 23);
    recip(((alpha2 == 0) ? 1 : alpha2) + ex * ex + ey * ey, e, m);
    return pack_record(ex, ey, c, m, e);
  endfunction

  // ---------------------------------------------------------------------------
  // One Jacobi iteration (algorithm section 3.5)
  // ---------------------------------------------------------------------------
  // Saturation and shift events seen by the reference, printed by the testbench
  typedef struct {
    longint pixels;
    longint bar_sat;
    longint rate_sat;
    longint corr_sat;
    longint next_sat;
    longint exp_gain;
    longint exp_round;
  } cover_t;

  cover_t ref_cover;

  typedef enum int {
    SatBar,
    SatRate,
    SatCorr,
    SatNext
  } sat_point_e;

  function automatic longint sat_count(longint value, int bits, sat_point_e point);
    longint result;
    result = sat(value, bits);
    if (result != value) begin
      case (point)
        SatBar:  ref_cover.bar_sat++;
        SatRate: ref_cover.rate_sat++;
        SatCorr: ref_cover.corr_sat++;
        default: ref_cover.next_sat++;
      endcase
    end
    return result;
  endfunction

  function automatic string cover_text();
    return $sformatf(
        {
          "pixels %0d, saturated: ubar %0d, t %0d, cu %0d, u' %0d; ", "exponent <= 4: %0d, > 4: %0d"
        },
        ref_cover.pixels,
        ref_cover.bar_sat,
        ref_cover.rate_sat,
        ref_cover.corr_sat,
        ref_cover.next_sat,
        ref_cover.exp_gain,
        ref_cover.exp_round
    );
  endfunction

  function automatic void jacobi(int width, int height, int k, ref int u[], ref int v[],
                                 ref logic [63:0] rec[], ref int u_next[], ref int v_next[]);
    int     xs     [3];
    int     ys     [3];
    longint acc    [2];
    longint avg    [2];
    longint bar    [2];
    longint grad   [2];
    longint corr   [2];
    longint c;
    longint m;
    longint e;
    longint numer;
    longint scaled;
    longint rate;
    longint dither;
    int     index;
    u_next = new[width * height];
    v_next = new[width * height];
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        for (int i = 0; i < 3; i++) begin
          xs[i] = clamp(x + i - 1, 0, width - 1);
          ys[i] = clamp(y + i - 1, 0, height - 1);
        end
        for (int comp = 0; comp < 2; comp++) begin
          longint w00, w01, w02, w10, w12, w20, w21, w22;
          if (comp == 0) begin
            w00 = u[ys[0]*width+xs[0]];
            w01 = u[ys[0]*width+xs[1]];
            w02 = u[ys[0]*width+xs[2]];
            w10 = u[ys[1]*width+xs[0]];
            w12 = u[ys[1]*width+xs[2]];
            w20 = u[ys[2]*width+xs[0]];
            w21 = u[ys[2]*width+xs[1]];
            w22 = u[ys[2]*width+xs[2]];
          end else begin
            w00 = v[ys[0]*width+xs[0]];
            w01 = v[ys[0]*width+xs[1]];
            w02 = v[ys[0]*width+xs[2]];
            w10 = v[ys[1]*width+xs[0]];
            w12 = v[ys[1]*width+xs[2]];
            w20 = v[ys[2]*width+xs[0]];
            w21 = v[ys[2]*width+xs[1]];
            w22 = v[ys[2]*width+xs[2]];
          end
          acc[comp] = 2 * (w01 + w21 + w10 + w12) + (w00 + w02 + w20 + w22);
          avg[comp] = rnd(acc[comp] * 87381, 16);
          bar[comp] = sat_count(rnd(avg[comp], 4), 16, SatBar);
        end
        index   = y * width + x;
        grad[0] = field(rec[index], 0, 13, 1'b1);
        grad[1] = field(rec[index], 13, 13, 1'b1);
        c       = field(rec[index], 26, 23, 1'b1);
        m       = field(rec[index], 49, 10, 1'b0);
        e       = field(rec[index], 59, 5, 1'b0);
        numer   = grad[0] * bar[0] + grad[1] * bar[1] + 64 * c;
        scaled  = numer * (1024 + m);
        if (e > 4) begin
          rate = sat_count(rnd(scaled, int'(e) - 4), 32, SatRate);
          ref_cover.exp_round++;
        end else begin
          rate = sat_count(scaled <<< (4 - e), 32, SatRate);
          ref_cover.exp_gain++;
        end
        dither = bayer((y + k) & 3, (x + (k >> 2)) & 3);
        for (int comp = 0; comp < 2; comp++) begin
          corr[comp] = sat_count(rnd(grad[comp] * rate, 11), 20, SatCorr);
        end
        u_next[index] = int'(sat_count((avg[0] - corr[0] + dither) >>> 4, 16, SatNext));
        v_next[index] = int'(sat_count((avg[1] - corr[1] + dither) >>> 4, 16, SatNext));
        ref_cover.pixels++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Scenes
  // ---------------------------------------------------------------------------
  // random_field   random flow and records from random gradients and ALPHA2
  // flat_region    constant flow, zero gradients, so nothing may change
  // smooth_ramp    u = x(x+1)/2 and v = y(y+1)/2 LSB, zero gradients
  // saturated_flow flow at the rails, large gradients, ALPHA2 1
  // alpha_one      extreme gradients and Et, ALPHA2 1
  // alpha_large    extreme gradients and Et, ALPHA2 2^24-1
  // raw_records    every record bit random, exponents 0 to 31
  function automatic bit make_scene(string scene, int width, int height, tb_rng rng, ref int u[], ref int v[],
                                    ref logic [63:0] rec[]);
    longint flat_u;
    longint flat_v;
    longint alpha2;
    u = new[width * height];
    v = new[width * height];
    rec = new[width * height];
    flat_u = rng.range(-8000, 8000);
    flat_v = rng.range(-8000, 8000);
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        int     index;
        longint ex;
        longint ey;
        longint et;
        index = y * width + x;
        case (scene)
          "random_field": begin
            u[index]   = int'(rng.range(-32768, 32767));
            v[index]   = int'(rng.range(-32768, 32767));
            ex         = rng.range(-4096, 4095);
            ey         = rng.range(-4096, 4095);
            et         = rng.range(-4096, 4095);
            alpha2     = rng.range(0, (1 << 24) - 1) >> rng.range(0, 23);
            rec[index] = make_record(ex, ey, et, u[index], v[index], alpha2);
          end
          "flat_region": begin
            u[index]   = int'(flat_u);
            v[index]   = int'(flat_v);
            rec[index] = make_record(0, 0, 0, flat_u, flat_v, rng.range(1, 1 << 20));
          end
          "smooth_ramp": begin
            u[index]   = int'(sat(longint'(x) * (x + 1) / 2, 16));
            v[index]   = int'(sat(longint'(y) * (y + 1) / 2, 16));
            rec[index] = make_record(0, 0, 0, u[index], v[index], 1);
          end
          "saturated_flow": begin
            u[index]   = rng.chance(50) ? 32767 : -32768;
            v[index]   = rng.chance(50) ? 32767 - int'(rng.range(0, 3)) : -32768;
            ex         = rng.chance(50) ? 4095 : -4096;
            ey         = rng.range(-4096, 4095);
            et         = rng.chance(50) ? 4095 : -4096;
            rec[index] = make_record(ex, ey, et, u[index], v[index], 1);
          end
          "alpha_one", "alpha_large": begin
            u[index]   = int'(rng.range(-32768, 32767));
            v[index]   = int'(rng.range(-32768, 32767));
            ex         = rng.chance(30) ? (rng.chance(50) ? 4095 : -4096) : rng.range(-8, 8);
            ey         = rng.chance(30) ? (rng.chance(50) ? 4095 : -4096) : rng.range(-8, 8);
            et         = rng.chance(50) ? (rng.chance(50) ? 4095 : -4096) : rng.range(-4096, 4095);
            alpha2     = (scene == "alpha_one") ? 1 : (1 << 24) - 1;
            rec[index] = make_record(ex, ey, et, u[index], v[index], alpha2);
          end
          "raw_records": begin
            u[index]   = int'(rng.range(-32768, 32767));
            v[index]   = int'(rng.range(-32768, 32767));
            rec[index] = rng.next();
          end
          default: return 1'b0;
        endcase
      end
    end
    return 1'b1;
  endfunction

endpackage
/* verilator lint_on DECLFILENAME */
/* verilator lint_on WIDTHEXPAND */
