// Transaction-level model of the angle-of-arrival estimator
`ifndef LH_AOA_MODEL_SVH
`define LH_AOA_MODEL_SVH

// Sparse image of the memory, with the fill of lh_axi_mem for words never written
class lh_aoa_image;
  logic [127:0] words[longint unsigned];

  static function logic [127:0] fill_word(longint unsigned word);
    logic [127:0] data;
    for (int lane = 0; lane < 4; lane++) begin
      data[32*lane+:32] = 32'((word << 4) + 4 * lane) ^ 32'hA5A5_A5A5;
    end
    return data;
  endfunction

  function logic [127:0] read_beat(longint unsigned addr);
    longint unsigned word = (addr & 64'hFF_FFFF_FFFF) >> 4;
    if (words.exists(word)) return words[word];
    return fill_word(word);
  endfunction

  function logic [31:0] read32(longint unsigned addr);
    logic [127:0] beat = read_beat(addr);
    return beat[32*((addr>>2)&3)+:32];
  endfunction

  function void write32(longint unsigned addr, logic [31:0] data);
    longint unsigned word = (addr & 64'hFF_FFFF_FFFF) >> 4;
    logic [127:0] beat = read_beat(addr);
    beat[32*((addr>>2)&3)+:32] = data;
    words[word] = beat;
  endfunction

  function void copy_from(lh_aoa_image other);
    foreach (other.words[word]) words[word] = other.words[word];
  endfunction
endclass

// Registers of one job and the tables it takes at its start
class lh_aoa_job;
  longint unsigned list;
  longint unsigned result;
  int cap = 1024;
  longint unsigned row_base[4];
  longint unsigned header[4];
  bit [1:0] elem_source[16];
  bit [1:0] elem_channel[16];
  int cal_re[16];
  int cal_im[16];
  bit cal_en;

  function new();
    for (int e = 0; e < 16; e++) begin
      elem_source[e] = 2'(e / 4);
      elem_channel[e] = 2'(e % 4);
      cal_re[e] = 32767;
      cal_im[e] = 0;
    end
  endfunction

  function logic [31:0] elem_map_word(int half);
    logic [31:0] word = '0;
    for (int e = 0; e < 8; e++) word[4*e+:4] = {elem_source[8*half+e], elem_channel[8*half+e]};
    return word;
  endfunction

  function logic [31:0] cal_word(int e);
    return {16'(cal_im[e]), 16'(cal_re[e])};
  endfunction
endclass

// Numerics of one cell, kept for the NumPy check
typedef struct {
  int cell_i[16];
  int cell_q[16];
  int cell_e[16];
  int failed;
  int exponent;
  int z_re[16];
  int z_im[16];
  int p;
  int q;
  longint unsigned s0;
  int offset_u;
  int offset_v;
  int u;
  int v;
  bit invisible;
  logic [31:0] power;
} lh_aoa_cell_result_t;

class lh_aoa_model;
  localparam logic [31:0] LIST_MAGIC = 32'h5444_484C;
  localparam logic [31:0] CHAN_MAGIC = 32'h4D43_484C;
  localparam logic [31:0] RESULT_MAGIC = 32'h414F_484C;

  // Result header flags
  localparam int F_VALID = 0;
  localparam int F_ABORTED = 1;
  localparam int F_AXI_ERROR = 2;
  localparam int F_HEADERS_ONLY = 3;
  localparam int F_OVERFLOW = 4;
  localparam int F_MISMATCH = 5;
  localparam int F_STALE = 6;
  localparam int F_FORMAT = 7;
  localparam int F_LIST_AXI_ERROR = 8;
  localparam int F_LIST_OVERFLOW = 9;
  localparam logic [31:0] ERROR_FLAGS = 32'h0000_00F6;

  // Source header flags
  localparam int S_VALID = 0;
  localparam int S_ABORTED = 1;
  localparam int S_AXI_ERROR = 2;
  localparam int S_HEADERS_ONLY = 3;
  localparam int S_OVERFLOW = 4;

  // Entry flags
  localparam int E_INVISIBLE = 0;
  localparam int E_ELEM_ERROR = 1;
  localparam int E_ENTRY_ERROR = 2;
  localparam int E_FORMAT = 3;

  int twiddle_re[16];
  int twiddle_im[16];
  int recip[1024];

  // Read error ranges [lo, hi), as given to the memory model
  longint unsigned err_lo[$];
  longint unsigned err_hi[$];

  // Expected outcome of the last job
  logic [31:0] open_header[16];
  logic [31:0] final_header[16];
  logic [31:0] entries[$][4];
  lh_aoa_cell_result_t cells[$];
  bit cell_valid[$];
  int entries_flagged;
  int axi_error_bursts;
  bit irq_error;
  bit headers_only;
  int element_reads;
  int entry_reads;
  longint unsigned element_beats[$];

  // Headers (list, then sources) that fail only on the second read
  bit second_error[5];

  function new();
    real angle;
    for (int k = 0; k < 16; k++) begin
      angle = -2.0 * 3.14159265358979323846 * real'(k) / 16.0;
      twiddle_re[k] = round_real(65536.0 * $cos(angle));
      twiddle_im[k] = round_real(65536.0 * $sin(angle));
    end
    for (int i = 0; i < 1024; i++) begin
      longint unsigned den = longint'(2049 + 2 * i);
      longint unsigned quo = (64'd1 << 28) / den;
      longint unsigned rem = (64'd1 << 28) % den;
      recip[i] = int'(quo + ((2 * rem > den) ? 1 : 0));
    end
  endfunction

  // No twiddle lies on a tie, so plain rounding is enough here
  static function int round_real(real x);
    return int'($floor(x + 0.5));
  endfunction

  // x / 2^shift rounded to nearest, ties to even
  static function longint rne_shift(longint x, int shift);
    longint quo;
    longint rem;
    longint half;
    if (shift <= 0) return x <<< (-shift);
    if (shift > 62) return 0;
    quo  = x >>> shift;
    rem  = x - (quo <<< shift);
    half = 64'sd1 <<< (shift - 1);
    if (rem > half || (rem == half && quo[0])) quo++;
    return quo;
  endfunction

  static function int leading_one(longint unsigned x);
    for (int bit_index = 63; bit_index >= 0; bit_index--) if (x[bit_index]) return bit_index;
    return -1;
  endfunction

  function void add_read_error(longint unsigned lo, longint unsigned hi);
    err_lo.push_back(lo);
    err_hi.push_back(hi);
  endfunction

  function void clear_read_errors();
    err_lo.delete();
    err_hi.delete();
  endfunction

  function bit read_error(longint unsigned addr);
    addr = addr & 64'hFF_FFFF_FFF0;
    foreach (err_lo[index]) if (addr >= err_lo[index] && addr < err_hi[index]) return 1'b1;
    return 1'b0;
  endfunction

  function bit header_error(longint unsigned addr);
    for (int beat = 0; beat < 4; beat++) if (read_error(addr + 16 * beat)) return 1'b1;
    return 1'b0;
  endfunction

  // Beam power S0 x 2^(2 Es) as binary32
  static function logic [31:0] power_bits(longint unsigned s0, int exponent);
    int lead;
    int value_exp;
    longint unsigned mant;
    if (s0 == 0) return 32'h0;
    lead = leading_one(s0);
    if (lead <= 23) mant = s0 << (23 - lead);
    else mant = longint'(rne_shift(longint'(s0), lead - 23));
    value_exp = lead + 2 * exponent;
    if (value_exp < -126) return 32'h0;
    if (mant == (64'd1 << 24)) begin
      mant = mant >> 1;
      value_exp++;
    end
    if (value_exp > 127) return 32'h7F7F_FFFF;
    return {1'b0, 8'(value_exp + 127), mant[22:0]};
  endfunction

  // Fit offset in Q1.15 units from the peak and its two neighbours
  function int fit_offset(longint unsigned s0, longint unsigned below, longint unsigned above);
    longint a = longint'(s0 - below);
    longint b = longint'(s0 - above);
    longint unsigned den = longint'(a + b);
    longint num = a - b;
    int lead;
    int index;
    longint nt;
    if (den == 0) return 0;
    lead = leading_one(den);
    if (lead >= 10) index = int'(den >> (lead - 10)) - 1024;
    else index = int'(den << (10 - lead)) - 1024;
    if (lead >= 14) nt = num >>> (lead - 14);
    else nt = num <<< (14 - lead);
    return int'(rne_shift(nt * longint'(recip[index]), 20));
  endfunction

  // Numerics of one cell from its 16 channel map cells
  function lh_aoa_cell_result_t compute_cell(logic [31:0] raw[16], bit failed[16], lh_aoa_job job);
    lh_aoa_cell_result_t r;
    int emax = -128;
    longint a_re[16];
    longint a_im[16];
    longint b1_re[4][16];
    longint b1_im[4][16];
    longint unsigned power[16][16];
    longint sum_re;
    longint sum_im;
    int g_best;
    int u;
    int v;

    r.failed = 0;
    for (int e = 0; e < 16; e++) begin
      if (failed[e]) begin
        r.cell_i[e] = 0;
        r.cell_q[e] = 0;
        r.cell_e[e] = -128;
        r.failed++;
      end else begin
        r.cell_i[e] = int'($signed(raw[e][11:0]));
        r.cell_q[e] = int'($signed(raw[e][23:12]));
        r.cell_e[e] = int'($signed(raw[e][31:24]));
      end
      if (r.cell_e[e] > emax) emax = r.cell_e[e];
    end
    r.exponent = emax - 4;

    // Alignment and calibration
    for (int e = 0; e < 16; e++) begin
      int shift = emax - 4 - r.cell_e[e];
      a_re[e] = rne_shift(longint'(r.cell_i[e]), shift);
      a_im[e] = rne_shift(longint'(r.cell_q[e]), shift);
      if (job.cal_en) begin
        r.z_re[e] = int'(rne_shift(a_re[e] * job.cal_re[e] - a_im[e] * job.cal_im[e], 15));
        r.z_im[e] = int'(rne_shift(a_re[e] * job.cal_im[e] + a_im[e] * job.cal_re[e], 15));
      end else begin
        r.z_re[e] = int'(a_re[e]);
        r.z_im[e] = int'(a_im[e]);
      end
    end

    // Azimuth stage
    for (int m = 0; m < 4; m++) begin
      for (int p = 0; p < 16; p++) begin
        sum_re = 0;
        sum_im = 0;
        for (int n = 0; n < 4; n++) begin
          int k = (n * (p + 8)) % 16;
          sum_re += longint'(r.z_re[4*m+n]) * twiddle_re[k] - longint'(r.z_im[4*m+n]) * twiddle_im[k];
          sum_im += longint'(r.z_re[4*m+n]) * twiddle_im[k] + longint'(r.z_im[4*m+n]) * twiddle_re[k];
        end
        b1_re[m][p] = rne_shift(sum_re, 16);
        b1_im[m][p] = rne_shift(sum_im, 16);
      end
    end

    // Elevation stage and power
    for (int p = 0; p < 16; p++) begin
      for (int q = 0; q < 16; q++) begin
        longint b2_re;
        longint b2_im;
        sum_re = 0;
        sum_im = 0;
        for (int m = 0; m < 4; m++) begin
          int k = (m * (q + 8)) % 16;
          sum_re += b1_re[m][p] * twiddle_re[k] - b1_im[m][p] * twiddle_im[k];
          sum_im += b1_re[m][p] * twiddle_im[k] + b1_im[m][p] * twiddle_re[k];
        end
        b2_re = rne_shift(sum_re, 16);
        b2_im = rne_shift(sum_im, 16);
        power[p][q] = longint'(b2_re * b2_re + b2_im * b2_im);
      end
    end

    // Maximum, lowest grid index on ties
    g_best = 0;
    for (int g = 1; g < 256; g++) begin
      if (power[g/16][g%16] > power[g_best/16][g_best%16]) g_best = g;
    end
    r.p = g_best / 16;
    r.q = g_best % 16;
    r.s0 = power[r.p][r.q];

    // Fit along each axis, circular
    r.offset_u = fit_offset(r.s0, power[(r.p+15)%16][r.q], power[(r.p+1)%16][r.q]);
    r.offset_v = fit_offset(r.s0, power[r.p][(r.q+15)%16], power[r.p][(r.q+1)%16]);
    u = int'($signed(16'(-32768 + 4096 * r.p + r.offset_u)));
    v = int'($signed(16'(-32768 + 4096 * r.q + r.offset_v)));
    r.u = u;
    r.v = v;
    r.invisible = (longint'(u) * u + longint'(v) * v) > (64'sd1 <<< 30);
    r.power = power_bits(r.s0, r.exponent);
    return r;
  endfunction

  // Address of element e of cell (row, doppler)
  static function longint unsigned element_addr(lh_aoa_job job, int e, int row, int doppler,
                                                int m);
    longint unsigned offset;
    offset = ((longint'(job.elem_channel[e]) * 256 + row) * m + doppler) * 4;
    return (job.row_base[job.elem_source[e]] + offset) & 64'hFF_FFFF_FFFF;
  endfunction

  // Runs one job to its end. second_image holds the memory as the second
  // header read sees it (the same image when nothing is rewritten).
  // open_write_error and entry_write_error name the result writes that fail,
  // and the final header's own write error is left to the caller.
  function void run(lh_aoa_job job, lh_aoa_image image, lh_aoa_image second_image,
                    bit open_write_error = 0, int entry_write_errors = 0);
    logic [31:0] list_hdr[16];
    logic [31:0] src_hdr[4][16];
    logic [31:0] flags = '0;
    bit hdr_read_error = 0;
    bit mismatch = 0;
    int count;
    int m;
    int todo;
    int flagged = 0;

    entries.delete();
    cells.delete();
    cell_valid.delete();
    axi_error_bursts = 0;
    element_reads = 0;
    entry_reads = 0;
    element_beats.delete();

    // First header read
    for (int w = 0; w < 16; w++) list_hdr[w] = image.read32(job.list + 4 * w);
    for (int s = 0; s < 4; s++)
    for (int w = 0; w < 16; w++) src_hdr[s][w] = image.read32(job.header[s] + 4 * w);
    if (header_error(job.list)) begin
      hdr_read_error = 1;
      axi_error_bursts++;
    end
    for (int s = 0; s < 4; s++) begin
      if (header_error(job.header[s])) begin
        hdr_read_error = 1;
        axi_error_bursts++;
      end
    end
    count = int'(list_hdr[2]);
    m = int'(list_hdr[5]);

    // Header check
    if (list_hdr[0] != LIST_MAGIC || !list_hdr[3][S_VALID] || list_hdr[3][S_HEADERS_ONLY] ||
        list_hdr[3][S_ABORTED] || list_hdr[2] > 1024 ||
        !(list_hdr[5] == 128 || list_hdr[5] == 256 || list_hdr[5] == 512))
      mismatch = 1;
    for (int s = 0; s < 4; s++) begin
      if (src_hdr[s][0] != CHAN_MAGIC || !src_hdr[s][4][S_VALID] ||
          src_hdr[s][4][S_HEADERS_ONLY] || src_hdr[s][4][S_ABORTED] ||
          src_hdr[s][4][S_AXI_ERROR] || src_hdr[s][2] != list_hdr[5] ||
          src_hdr[s][6] != list_hdr[6] || src_hdr[s][12] != list_hdr[12] ||
          src_hdr[s][13] != list_hdr[13])
        mismatch = 1;
    end
    headers_only = hdr_read_error || mismatch;

    // Header words that do not depend on the outcome
    foreach (open_header[w]) open_header[w] = '0;
    open_header[0] = RESULT_MAGIC;
    open_header[4] = 32'(job.cap);
    if (!header_error(job.list)) begin
      open_header[1]  = list_hdr[1];
      open_header[5]  = list_hdr[5];
      open_header[6]  = list_hdr[6];
      open_header[7]  = list_hdr[2];
      open_header[12] = list_hdr[12];
      open_header[13] = list_hdr[13];
      flags[F_LIST_AXI_ERROR] = list_hdr[3][S_AXI_ERROR];
      flags[F_LIST_OVERFLOW] = list_hdr[3][S_OVERFLOW];
    end
    final_header = open_header;
    if (hdr_read_error) flags[F_AXI_ERROR] = 1;
    else if (mismatch) flags[F_MISMATCH] = 1;
    if (open_write_error) flags[F_AXI_ERROR] = 1;

    if (headers_only) begin
      flags[F_HEADERS_ONLY] = 1;
      todo = 0;
    end else begin
      todo = (count < job.cap) ? count : job.cap;
      if (count > job.cap) flags[F_OVERFLOW] = 1;
    end

    // Entries
    for (int i = 0; i < todo; i++) begin
      logic [31:0] word0;
      logic [31:0] result[4];
      int row;
      int doppler;
      longint unsigned entry_addr = job.list + 64 + 16 * i;
      entry_reads++;
      word0 = image.read32(entry_addr);
      result = '{default: '0};
      if (read_error(entry_addr)) begin
        result[3][E_ENTRY_ERROR] = 1;
        flags[F_AXI_ERROR] = 1;
        axi_error_bursts++;
        cells.push_back(cells.size() > 0 ? cells[0] : '{default: 0});
        cell_valid.push_back(0);
      end else begin
        row = int'(word0[15:0]);
        doppler = int'(word0[31:16]);
        result[0] = word0;
        if (row >= 256 || doppler >= m) begin
          result[3][E_FORMAT] = 1;
          flags[F_FORMAT] = 1;
          cells.push_back(cells.size() > 0 ? cells[0] : '{default: 0});
          cell_valid.push_back(0);
        end else begin
          logic [31:0] raw[16];
          bit failed[16];
          lh_aoa_cell_result_t r;
          for (int e = 0; e < 16; e++) begin
            longint unsigned addr = element_addr(job, e, row, doppler, m);
            element_reads++;
            element_beats.push_back(addr & 64'hFF_FFFF_FFF0);
            raw[e] = image.read32(addr);
            failed[e] = read_error(addr);
            if (failed[e]) begin
              flags[F_AXI_ERROR] = 1;
              axi_error_bursts++;
            end
          end
          r = compute_cell(raw, failed, job);
          result[1] = {16'(r.v), 16'(r.u)};
          result[2] = r.power;
          result[3][E_INVISIBLE] = r.invisible;
          result[3][E_ELEM_ERROR] = (r.failed > 0);
          result[3][19:16] = 4'(r.p);
          result[3][23:20] = 4'(r.q);
          result[3][28:24] = 5'(r.failed);
          cells.push_back(r);
          cell_valid.push_back(1);
        end
      end
      if (result[3][3:0] != 0) flagged++;
      entries.push_back(result);
    end

    // Second header read
    if (!headers_only) begin
      logic [31:0] again[16];
      longint unsigned addrs[5];
      addrs[0] = job.list;
      for (int s = 0; s < 4; s++) addrs[s+1] = job.header[s];
      for (int h = 0; h < 5; h++) begin
        if (header_error(addrs[h]) || second_error[h]) begin
          flags[F_AXI_ERROR] = 1;
          axi_error_bursts++;
        end else begin
          for (int w = 0; w < 16; w++) again[w] = second_image.read32(addrs[h] + 4 * w);
          if (h == 0) begin
            if (again[12] != list_hdr[12] || again[13] != list_hdr[13] || !again[3][S_VALID])
              flags[F_STALE] = 1;
          end else begin
            if (again[12] != src_hdr[h-1][12] || again[13] != src_hdr[h-1][13] ||
                !again[4][S_VALID])
              flags[F_STALE] = 1;
          end
        end
      end
    end

    if (entry_write_errors > 0) begin
      flags[F_AXI_ERROR] = 1;
      axi_error_bursts += entry_write_errors;
    end
    if (open_write_error) axi_error_bursts++;

    flags[F_VALID] = 1;
    final_header[2] = 32'(todo);
    final_header[3] = flags;
    final_header[8] = 32'(flagged);
    entries_flagged = flagged;
    irq_error = (flags & ERROR_FLAGS) != 0;
  endfunction
endclass

`endif
