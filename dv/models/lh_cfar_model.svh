// Bit-exact detection rules and list region of the CFAR detector.
// lh_cfar_model::detect(cells, m, frame_exp, cfg, dets) gives every detection of a frame in
// raster order (cells[row * m + d], binary32 patterns), and list_region() the header and entry
// words that the list of that frame must hold.
`ifndef LH_CFAR_MODEL_SVH
`define LH_CFAR_MODEL_SVH

class lh_cfar_model;
  localparam int ROWS = lh_pkg::RANGE_BINS;
  localparam int X_W = lh_pkg::CFAR_X_W;
  localparam int SUM_W = lh_pkg::CFAR_SUM_W;
  localparam int WIDE_W = 128;

  // Header flag bits
  localparam logic [31:0] FLAG_VALID = 32'h01;
  localparam logic [31:0] FLAG_ABORTED = 32'h02;
  localparam logic [31:0] FLAG_AXI_ERROR = 32'h04;
  localparam logic [31:0] FLAG_HEADERS_ONLY = 32'h08;
  localparam logic [31:0] FLAG_OVERFLOW = 32'h10;

  typedef struct {
    int row;
    int doppler;
    logic [31:0] power;
    logic [31:0] range_sum;
    logic [31:0] doppler_stat;
    logic [SUM_W-1:0] range_sum_int;
    logic [SUM_W-1:0] doppler_stat_int;
  } det_t;

  typedef logic [31:0] words_t[$];

  // A cell the Doppler engine can produce: positive, finite, and X below 2^63
  static function bit cell_legal(logic [31:0] pattern, logic signed [7:0] frame_exp);
    logic [WIDE_W-1:0] wide;
    int shift;
    if (pattern[31] || pattern[30:23] == 8'hFF) return 1'b0;
    shift = cell_shift(pattern, frame_exp);
    if (shift <= 0) return 1'b1;
    if (shift > 80) return (pattern[30:0] == 0);
    wide = WIDE_W'(cell_mantissa(pattern)) << shift;
    return (wide >> X_W) == 0;
  endfunction

  static function logic [23:0] cell_mantissa(logic [31:0] pattern);
    return (pattern[30:23] == 0) ? {1'b0, pattern[22:0]} : {1'b1, pattern[22:0]};
  endfunction

  // Power of two that takes the mantissa to X
  static function int cell_shift(logic [31:0] pattern, logic signed [7:0] frame_exp);
    int unbiased;
    unbiased = (pattern[30:23] == 0) ? -149 : int'(pattern[30:23]) - 150;
    return unbiased + 4 - 2 * int'(frame_exp);
  endfunction

  // X = P x 2^(4 - 2E), bits below 2^0 dropped
  static function logic [X_W-1:0] cell_value(logic [31:0] pattern, logic signed [7:0] frame_exp);
    logic [23:0] mantissa;
    int shift;
    if (!cell_legal(pattern, frame_exp)) begin
      $error("lh_cfar_model: cell %h is outside the detector's input range at exponent %0d",
             pattern, frame_exp);
      return '0;
    end
    mantissa = cell_mantissa(pattern);
    shift = cell_shift(pattern, frame_exp);
    if (mantissa == 0) return '0;
    if (shift >= 0) return X_W'(WIDE_W'(mantissa) << shift);
    if (shift <= -24) return '0;
    return X_W'(mantissa >> (-shift));
  endfunction

  // value x 2^scale rounded to binary32, nearest even, overflow to infinity
  static function logic [31:0] to_binary32(logic [WIDE_W-1:0] value, int scale);
    int top;
    int exponent;
    int drop;
    logic [WIDE_W-1:0] kept;
    logic [WIDE_W-1:0] rest;
    logic [WIDE_W-1:0] half;
    logic [31:0] bits;
    if (value == 0) return 32'h0;
    top = WIDE_W - 1;
    while (!value[top]) top--;
    exponent = top + scale;

    // Number of low bits that fall below the last kept bit: 24 significant
    // bits for a normal result, the 2^-149 grid for a subnormal one
    if (exponent >= -126) drop = top - 23;
    else drop = -149 - scale;

    if (drop <= 0) begin
      kept = value << (-drop);
    end else if (drop >= WIDE_W) begin
      kept = '0;
      if (drop == top + 1 && value != (WIDE_W'(1) << top)) kept = 1;
    end else begin
      kept = value >> drop;
      rest = value & ((WIDE_W'(1) << drop) - 1);
      half = WIDE_W'(1) << (drop - 1);
      if (rest > half || (rest == half && kept[0])) kept++;
    end

    // Subnormal results are the integer on the 2^-149 grid, and a carry into
    // bit 23 is the smallest normal, so the pattern is the integer itself
    if (exponent < -126) return 32'(kept);

    if (kept[24]) begin
      kept = kept >> 1;
      exponent++;
    end
    if (exponent > 127) return 32'h7F80_0000;
    bits = {1'b0, 8'(exponent + 127), kept[22:0]};
    return bits;
  endfunction

  static function int wrap(int index, int m);
    return ((index % m) + m) % m;
  endfunction

  // Every detection of a frame, in raster order
  static function void detect(input logic [31:0] cells[], input int m,
                              input logic signed [7:0] frame_exp, input lh_pkg::lh_cfar_cfg_t cfg,
                              ref det_t dets[$]);
    logic [X_W-1:0] x[];
    int guard_r;
    int train_r;
    int guard_d;
    int train_d;
    int scale;
    int rank;
    dets.delete();
    if (cells.size() == 0) return;
    if (cells.size() != ROWS * m) begin
      $error("lh_cfar_model: %0d cells for M = %0d", cells.size(), m);
      return;
    end
    guard_r = int'(cfg.guard_r);
    train_r = int'(cfg.train_r);
    guard_d = int'(cfg.guard_d);
    train_d = int'(cfg.train_d);
    scale = 2 * int'(frame_exp) - 4;
    rank = int'(cfg.k);
    if (cfg.guard_r > 2 || cfg.train_r == 0 || cfg.train_r > 4 || cfg.guard_d > 4 ||
        cfg.train_d == 0 || cfg.train_d > 8 || rank == 0 || rank > 2 * train_d) begin
      $error("lh_cfar_model: settings outside the register limits");
      return;
    end

    x = new[cells.size()];
    foreach (cells[index]) x[index] = cell_value(cells[index], frame_exp);

    for (int row = int'(cfg.min_range); row <= int'(cfg.max_range) && row < ROWS; row++) begin
      for (int d = 0; d < m; d++) begin
        logic [X_W-1:0] cut;
        logic [SUM_W-1:0] lower;
        logic [SUM_W-1:0] upper;
        logic [SUM_W-1:0] range_sum;
        logic [SUM_W-1:0] doppler_stat;
        logic [X_W-1:0] training[$];
        bit peak;
        cut  = x[row*m+d];

        // Peak test: strictly above neighbours earlier in raster order
        peak = 1'b1;
        for (int a = -1; a <= 1 && peak; a++) begin
          for (int b = -1; b <= 1; b++) begin
            int nrow;
            int nd;
            bit earlier;
            if (a == 0 && b == 0) continue;
            nrow = row + a;
            if (nrow < 0 || nrow >= ROWS) continue;
            nd = wrap(d + b, m);
            earlier = (nrow < row) || (nrow == row && nd < d);
            if (earlier ? (x[nrow*m+nd] >= cut) : (x[nrow*m+nd] > cut)) begin
              peak = 1'b0;
              break;
            end
          end
        end
        if (!peak) continue;

        // Range training sum, a side past the edge replaced by the other side
        lower = '0;
        upper = '0;
        for (int j = guard_r + 1; j <= guard_r + train_r; j++) begin
          if (row - j >= 0) lower += SUM_W'(x[(row-j)*m+d]);
          if (row + j < ROWS) upper += SUM_W'(x[(row+j)*m+d]);
        end
        if (row - guard_r - train_r < 0) range_sum = 2 * upper;
        else if (row + guard_r + train_r >= ROWS) range_sum = 2 * lower;
        else range_sum = lower + upper;

        // Doppler statistic, circular
        for (int j = 1; j <= train_d; j++) begin
          training.push_back(x[row*m+wrap(d-guard_d-j, m)]);
          training.push_back(x[row*m+wrap(d+guard_d+j, m)]);
        end
        if (cfg.os_mode) begin
          training.sort();
          doppler_stat = SUM_W'(training[rank-1]);
        end else begin
          doppler_stat = '0;
          foreach (training[index]) doppler_stat += SUM_W'(training[index]);
        end

        if (WIDE_W'(cut) * 256 <= WIDE_W'(cfg.alpha_r) * WIDE_W'(range_sum)) continue;
        if (WIDE_W'(cut) * 256 <= WIDE_W'(cfg.alpha_d) * WIDE_W'(doppler_stat)) continue;

        begin
          det_t det;
          det.row = row;
          det.doppler = d;
          det.power = cells[row*m+d];
          det.range_sum_int = range_sum;
          det.doppler_stat_int = doppler_stat;
          det.range_sum = to_binary32(WIDE_W'(range_sum), scale);
          det.doppler_stat = to_binary32(WIDE_W'(doppler_stat), scale);
          dets.push_back(det);
        end
      end
    end
  endfunction

  // The four words of a list entry
  static function void entry_words(input det_t det, output logic [31:0] words[4]);
    words[0] = (32'(det.doppler) << 16) | 32'(det.row);
    words[1] = det.power;
    words[2] = det.range_sum;
    words[3] = det.doppler_stat;
  endfunction

  // Header words of the list. flags are the frame's flags as the header
  // writer sees them (aborted, AXI error, headers only); the final header adds
  // VALID and OVERFLOW.
  static function void header_words(input det_t dets[$], input int m,
                                    input lh_pkg::lh_cfar_cfg_t cfg, input logic [31:0] seq,
                                    input logic [31:0] flags, input int range_start, input int ctx,
                                    input bit final_header, output logic [31:0] words[16]);
    int found;
    int cap;
    found = dets.size();
    cap = int'(cfg.det_cap);
    words = '{default: 32'h0};
    words[0] = lh_pkg::LIST_HDR_MAGIC;
    words[1] = seq;
    words[4] = 32'(cap);
    words[5] = 32'(m);
    words[6] = 32'(range_start);
    words[7] = 32'(ctx);
    if (final_header) begin
      words[2] = 32'((found < cap) ? found : cap);
      words[3] = flags | FLAG_VALID | ((found > cap) ? FLAG_OVERFLOW : 32'h0);
      words[8] = 32'(found);
    end
  endfunction

  // The whole list region as words from LIST_BASE + ctx x 0x8000: the final
  // header, then the entries up to the cap
  static function words_t list_region(
      input det_t dets[$], input int m, input lh_pkg::lh_cfar_cfg_t cfg, input logic [31:0] seq,
      input logic [31:0] flags, input int range_start, input int ctx);
    words_t region;
    logic [31:0] header[16];
    logic [31:0] entry[4];
    header_words(dets, m, cfg, seq, flags, range_start, ctx, 1'b1, header);
    foreach (header[word]) region.push_back(header[word]);
    for (int index = 0; index < dets.size() && index < int'(cfg.det_cap); index++) begin
      entry_words(dets[index], entry);
      foreach (entry[word]) region.push_back(entry[word]);
    end
    return region;
  endfunction

endclass

`endif
