// Detection lists of moving targets with clutter, for the tracker
`ifndef LH_TRK_SCENE_SVH
`define LH_TRK_SCENE_SVH

class lh_trk_scene;
  // Targets. Range is in bins and velocity in units, unwrapped. Accelerations
  // are in velocity units per 10^6 ticks.
  real r_true[$];
  real v_true[$];
  real accel[$];
  int first_list[$];
  int last_list[$];
  real p_detect[$];
  bit detected[$];

  // Manoeuvres, extra acceleration over a span of lists
  int turn_target[$];
  int turn_first[$];
  int turn_last[$];
  real turn_accel[$];

  // Frame, interval and clutter, with the values of the next list
  int m = 512;
  int range_start = 0;
  int m_next = 512;
  int range_start_next = 0;
  longint unsigned dt_ticks = 1_000_000;
  longint unsigned dt_next = 1_000_000;
  int tau_scale = 270_000;
  int clutter = 0;

  // Lists made so far, the last one being lists - 1
  int lists = 0;
  longint unsigned time_stamp;
  bit [31:0] seq;

  // Own generator, so a seed gives the same scene on every simulator
  bit [63:0] random_state;

  function new(int unsigned seed);
    random_state = {32'h9E37_79B9, seed} ^ 64'h2545_F491_4F6C_DD1D;
    void'(random());
    time_stamp = 64'd1_000_000_000 + longint'(random_below(1_000_000));
    seq = random();
  endfunction

  function bit [31:0] random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return random_state[63:32];
  endfunction

  function int unsigned random_below(int unsigned limit);
    return int'((longint'(random()) * limit) >> 32);
  endfunction

  function real uniform();
    return real'(random()) / 4294967296.0;
  endfunction

  function void add_target(real r0, real v0, real accel, int first_list, int last_list,
                           real p_detect);
    r_true.push_back(r0);
    v_true.push_back(v0);
    this.accel.push_back(accel);
    this.first_list.push_back(first_list);
    this.last_list.push_back(last_list);
    this.p_detect.push_back(p_detect);
    detected.push_back(1'b0);
  endfunction

  function void add_manoeuvre(int target, int first_list, int last_list, real accel);
    turn_target.push_back(target);
    turn_first.push_back(first_list);
    turn_last.push_back(last_list);
    turn_accel.push_back(accel);
  endfunction

  function void set_clutter(int per_list);
    clutter = per_list;
  endfunction

  function void set_frame(int m, int range_start);
    m_next = m;
    range_start_next = range_start;
  endfunction

  function void set_interval(longint unsigned dt_ticks);
    dt_next = dt_ticks;
  endfunction

  function void set_tau_scale(int tau_scale);
    this.tau_scale = tau_scale;
  endfunction

  function int num_truth();
    return r_true.size();
  endfunction

  function real truth_r(int k);
    return r_true[k];
  endfunction

  function real truth_v(int k);
    return v_true[k];
  endfunction

  function bit truth_present(int k);
    return lists > 0 && lists - 1 >= first_list[k] && lists - 1 <= last_list[k];
  endfunction

  function real acceleration(int k, int list);
    real total = accel[k];
    foreach (turn_target[index])
      if (turn_target[index] == k && list >= turn_first[index] && list <= turn_last[index])
        total += turn_accel[index];
    return total;
  endfunction

  // Motion over one interval, r moving by v x tau
  function void advance(longint unsigned dt);
    real tau_per_tick = real'(tau_scale) / (2.0 ** 48);
    real ticks = real'(dt);
    foreach (r_true[k]) begin
      real a = acceleration(k, lists) * 1.0e-6;
      r_true[k] += tau_per_tick * (v_true[k] * ticks + 0.5 * a * ticks * ticks);
      v_true[k] += a * ticks;
    end
  endfunction

  // Random binary32 power word between 2^low and 2^high
  function bit [31:0] power_word(int low, int high);
    return {1'b0, 8'(127 + low + random_below(high - low)), 23'(random())};
  endfunction

  function void next_list(lh_trk_job_in job_in);
    bit [31:0] cells[longint];
    int velocity_step;

    // Interval and frame of this list
    if (lists > 0) begin
      time_stamp += dt_next;
      advance(dt_next);
    end
    dt_ticks = dt_next;
    m = m_next;
    range_start = range_start_next;
    velocity_step = 512 / m;

    // Targets, one entry per cell
    foreach (r_true[k]) begin
      int row = $rtoi($floor(r_true[k] + 0.5)) - range_start;
      int bin = $rtoi($floor(v_true[k] / real'(velocity_step) + 0.5));
      longint key;
      detected[k] = 1'b0;
      if (lists < first_list[k] || lists > last_list[k]) continue;
      if (uniform() >= p_detect[k]) continue;
      if (row < 0 || row > 255) continue;
      bin = ((bin % m) + m) % m;
      key = longint'(row) * 1024 + longint'(bin);
      detected[k] = 1'b1;
      if (!cells.exists(key)) cells[key] = power_word(10, 24);
    end

    // Clutter, weaker on the whole
    for (int index = 0; index < clutter; index++) begin
      longint key = longint'(random_below(256)) * 1024 + longint'(random_below(m));
      if (!cells.exists(key)) cells[key] = power_word(4, 14);
    end

    // Header and entries in raster order
    foreach (job_in.hdr[word]) job_in.hdr[word] = '0;
    job_in.hdr[LW_MAGIC] = LIST_MAGIC;
    job_in.hdr[LW_SEQ] = seq;
    job_in.hdr[LW_COUNT] = cells.num();
    job_in.hdr[LW_FLAGS] = 32'h1;
    job_in.hdr[4] = ENTRY_MAX;
    job_in.hdr[LW_M] = m;
    job_in.hdr[LW_RANGE_START] = range_start;
    job_in.hdr[8] = cells.num();
    job_in.hdr[LW_TIME_LO] = time_stamp[31:0];
    job_in.hdr[LW_TIME_HI] = time_stamp[63:32];
    job_in.hdr2 = job_in.hdr;
    job_in.entries.delete();
    foreach (cells[key]) begin
      bit [31:0] words[4];
      words[0] = {16'(key % 1024), 16'(key / 1024)};
      words[1] = cells[key];
      words[2] = '0;
      words[3] = '0;
      job_in.entries.push_back(words);
    end
    job_in.hdr_read_error = 1'b0;
    job_in.entry_read_error = 1'b0;
    job_in.hdr2_read_error = 1'b0;
    job_in.abort_before_commit = 1'b0;
    job_in.abort_before_open = 1'b0;
    seq++;
    lists++;
  endfunction
endclass

`endif
