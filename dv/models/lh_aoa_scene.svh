// Channel maps and cell lists of targets at known directions, for the estimator
`ifndef LH_AOA_SCENE_SVH
`define LH_AOA_SCENE_SVH

class lh_aoa_scene;
  localparam real PI = 3.14159265358979323846;

  lh_aoa_image image;
  lh_aoa_job job;

  // Frame
  int m = 128;
  int range_start = 0;
  longint unsigned time_stamp;
  logic [31:0] seq;
  logic [31:0] list_flags = 32'h1;
  logic [31:0] src_flags[4] = '{default: 32'h1};

  // Levels: a value v is stored at source s as round(v / 2^source_shift[s])
  // with exponent base_exp + source_shift[s]. Element e adds elem_shift[e].
  int base_exp = -6;
  int source_shift[4] = '{default: 0};
  int elem_shift[16] = '{default: 0};
  real amplitude = 600.0;
  real noise_sigma = 4.0;

  // Entries written so far and the true direction of each
  int count = 0;
  real true_u[$];
  real true_v[$];
  bit has_target[$];

  // Source s is a block with its channel maps at chan_region + s x 16 MB,
  // and uses its context s mod 3
  longint unsigned chan_region;

  function new(lh_aoa_job job, longint unsigned list, longint unsigned chan_region,
               longint unsigned result);
    this.job = job;
    this.chan_region = chan_region;
    image = new();
    job.list = list;
    job.result = result;
    for (int s = 0; s < 4; s++) begin
      longint unsigned base = chan_region + s * 64'h100_0000;
      job.row_base[s] = base + (s % 3) * 64'h20_0000;
      job.header[s] = base + 64'h60_0000 + (s % 3) * 64;
    end
    time_stamp = {$urandom(), $urandom()};
    seq = $urandom();
  endfunction

  // Element beats of this scene's sources, also where a source wraps at 2^40
  function bit owns_element(longint unsigned addr);
    if (addr >= chan_region && addr < chan_region + 64'h400_0000) return 1'b1;
    for (int s = 0; s < 4; s++) begin
      if (((addr - job.row_base[s]) & 64'hFF_FFFF_FFFF) < 64'h20_0000) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Gaussian sample, Box-Muller
  static function real gauss();
    real u1 = (real'($urandom_range(1_000_000, 1)) - 0.5) / 1_000_000.0;
    real u2 = real'($urandom_range(1_000_000, 0)) / 1_000_000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  static function int saturate(real x, int limit);
    int value = int'($floor(x + 0.5));
    if (value > limit) return limit;
    if (value < -limit - 1) return -limit - 1;
    return value;
  endfunction

  function void write_cell(int e, int row, int doppler, real re, real im);
    int shift = source_shift[job.elem_source[e]] + elem_shift[e];
    real scale = 2.0 ** (-shift);
    int mant_i = saturate(re * scale, 2047);
    int mant_q = saturate(im * scale, 2047);
    logic [31:0] raw = {8'(base_exp + shift), 12'(mant_q), 12'(mant_i)};
    image.write32(lh_aoa_model::element_addr(job, e, row, doppler, m), raw);
  endfunction

  // Cell position of entry i, distinct for every entry of a list
  function logic [31:0] position(int i);
    int row = i % 256;
    int doppler = ((i / 256) * 37 + 5) % m;
    return {16'(doppler), 16'(row)};
  endfunction

  // One target at (u, v) in the cell of the next entry, with noise. Elements
  // outside the row and column masks get noise only.
  function void add_target(real u, real v, real amp = -1.0, int row_mask = 4'hF,
                           int col_mask = 4'hF);
    logic [31:0] word0 = position(count);
    if (amp < 0.0) amp = amplitude;
    for (int e = 0; e < 16; e++) begin
      int row_m = e / 4;
      int col_n = e % 4;
      real phase = PI * (col_n * u + row_m * v);
      real level = (row_mask[row_m] && col_mask[col_n]) ? amp : 0.0;
      real re = level * $cos(phase) + noise_sigma * gauss();
      real im = level * $sin(phase) + noise_sigma * gauss();

      // Calibration is to undo the element's own gain and phase
      if (job.cal_en) begin
        real c_re = real'(job.cal_re[e]) / 32768.0;
        real c_im = real'(job.cal_im[e]) / 32768.0;
        real mag2 = c_re * c_re + c_im * c_im;
        real raw_re = (re * c_re + im * c_im) / mag2;
        real raw_im = (im * c_re - re * c_im) / mag2;
        re = raw_re;
        im = raw_im;
      end
      write_cell(e, int'(word0[15:0]), int'(word0[31:16]), re, im);
    end
    add_entry(word0, 1'b1, u, v);
  endfunction

  // An entry whose word 0 is given, with no cells behind it
  function void add_entry(logic [31:0] word0, bit target = 1'b0, real u = 0.0, real v = 0.0);
    image.write32(job.list + 64 + 16 * count, word0);
    image.write32(job.list + 64 + 16 * count + 4, $urandom());
    image.write32(job.list + 64 + 16 * count + 8, $urandom());
    image.write32(job.list + 64 + 16 * count + 12, $urandom());
    true_u.push_back(u);
    true_v.push_back(v);
    has_target.push_back(target);
    count++;
  endfunction

  // Headers with the formats of the Lhotse-ISAC detection list and channel map
  function void write_headers(int list_count = -1);
    if (list_count < 0) list_count = count;
    write_list_header(list_count);
    for (int s = 0; s < 4; s++) write_chan_header(s, image);
  endfunction

  function void write_list_header(int list_count);
    logic [31:0] words[16] = '{default: '0};
    words[0]  = lh_aoa_model::LIST_MAGIC;
    words[1]  = seq;
    words[2]  = 32'(list_count);
    words[3]  = list_flags;
    words[4]  = 32'(list_count);
    words[5]  = 32'(m);
    words[6]  = 32'(range_start);
    words[7]  = 32'(1);
    words[8]  = 32'(list_count);
    words[12] = time_stamp[31:0];
    words[13] = time_stamp[63:32];
    for (int w = 0; w < 16; w++) image.write32(job.list + 4 * w, words[w]);
  endfunction

  function void write_chan_header(int s, lh_aoa_image target, longint unsigned stamp = time_stamp,
                                  logic [31:0] flags = src_flags[s]);
    logic [31:0] words[16] = '{default: '0};
    words[0]  = lh_aoa_model::CHAN_MAGIC;
    words[1]  = seq + 32'(s);
    words[2]  = 32'(m);
    words[3]  = 32'(base_exp);
    words[4]  = flags;
    words[6]  = 32'(range_start);
    words[7]  = 32'(1);
    words[12] = stamp[31:0];
    words[13] = stamp[63:32];
    for (int w = 0; w < 16; w++) target.write32(job.header[s] + 4 * w, words[w]);
  endfunction

  // Random element wiring: a permutation of the 16 source and channel pairs
  function void shuffle_elements();
    int pairs[16];
    for (int e = 0; e < 16; e++) pairs[e] = e;
    for (int e = 15; e > 0; e--) begin
      int other = $urandom_range(e, 0);
      int keep = pairs[e];
      pairs[e] = pairs[other];
      pairs[other] = keep;
    end
    for (int e = 0; e < 16; e++) begin
      job.elem_source[e]  = 2'(pairs[e] / 4);
      job.elem_channel[e] = 2'(pairs[e] % 4);
    end
  endfunction

  // Random calibration of unit magnitude or less
  function void random_calibration();
    job.cal_en = 1'b1;
    for (int e = 0; e < 16; e++) begin
      real phase = 2.0 * PI * real'($urandom_range(999, 0)) / 1000.0;
      real gain = 0.5 + real'($urandom_range(500, 0)) / 1000.0;
      job.cal_re[e] = saturate(32768.0 * gain * $cos(phase), 32767);
      job.cal_im[e] = saturate(32768.0 * gain * $sin(phase), 32767);
    end
    job.cal_re[0] = -32768;
    job.cal_im[0] = 0;
    job.cal_re[1] = 32767;
    job.cal_im[1] = -32768;
  endfunction
endclass

`endif
