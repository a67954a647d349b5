// Frames of the detector testbench: maps, settings, case files and dumps

class cfar_frame;
  int number;
  logic [CTX_W-1:0] ctx;
  lh_flen_e flen;
  int m;
  logic signed [EXP_W-1:0] frame_exp;
  bit headers_only;
  lh_cfar_cfg_t cfg;
  logic [SEQ_W-1:0] seq;
  logic [STAMP_W-1:0] stamp;
  logic [BIN_W-1:0] range_start;
  logic [31:0] ctx_flags;
  logic [ADDR_W-1:0] region;
  int error_kind;
  bit gate_force;
  bit test_en;
  logic [CELL_W-1:0] cells[];
  lh_cfar_model::det_t dets[$];

  // Hand-written detections of a case file, or -1 without one
  int case_found = -1;
  logic [31:0] case_dets[$];

  function void set_flen(lh_flen_e value);
    flen = value;
    m = flen_symbols(value);
  endfunction

  function void run_model();
    lh_cfar_model::detect(cells, m, frame_exp, cfg, dets);
  endfunction

  function int found();
    return dets.size();
  endfunction

  // Legal cell: V x 2^(2E - 4) with V below 2^62, rounded to binary32
  function logic [31:0] power(longint unsigned value);
    return lh_cfar_model::to_binary32(128'(value), 2 * int'(frame_exp) - 4);
  endfunction

  function void set_cell(int row, int doppler, longint unsigned value);
    cells[row*m+lh_cfar_model::wrap(doppler, m)] = power(value);
  endfunction

  // Random map. Style 0 draws from a few small values, so ties, zeros and
  // plateaus are common; style 1 spreads the noise over many octaves; style 2
  // is flat apart from the targets.
  function void fill_map(int style, int num_targets);
    int top_bit;
    longint unsigned level;
    cells   = new[RANGE_BINS * m];
    top_bit = 0;
    if (style == 1) top_bit = $urandom_range(36, 4);
    level = (style == 2) ? longint'($urandom_range(9, 1)) : 64'd4;
    for (int index = 0; index < RANGE_BINS * m; index++) begin
      longint unsigned value;
      case (style)
        0: value = 64'($urandom_range(7, 0));
        1: value = {$urandom, $urandom} >> (64 - $urandom_range(top_bit, 1));
        default: value = level;
      endcase
      cells[index] = power(value);
    end
    if (style == 1) level = 64'd1 << (top_bit - 1);

    // Targets on every edge and corner, some as plateaus across the wrap
    for (int target = 0; target < num_targets + 10; target++) begin
      int row;
      int doppler;
      longint unsigned value;
      row = $urandom_range(RANGE_BINS - 1, 0);
      doppler = $urandom_range(m - 1, 0);
      case (target)
        0: begin
          row = 0;
          doppler = 0;
        end
        1: begin
          row = RANGE_BINS - 1;
          doppler = m - 1;
        end
        2: begin
          row = 0;
          doppler = m - 1;
        end
        3: begin
          row = RANGE_BINS - 1;
          doppler = 0;
        end
        4: row = 0;
        5: row = RANGE_BINS - 1;
        6: doppler = 0;
        7: doppler = m - 1;
        8: row = $urandom_range(5, 1);
        9: row = RANGE_BINS - 1 - $urandom_range(5, 1);
        default: ;
      endcase
      value = level << $urandom_range(12, 2);
      if (value >= 64'd1 << 62) value = (64'd1 << 62) - 1;
      if ($urandom_range(3, 0) == 0) value = value + 64'($urandom_range(3, 0));
      set_cell(row, doppler, value);
      case ($urandom_range(
          5, 0
      ))
        0: set_cell(row, doppler + 1, value);
        1: set_cell(row, doppler - 1, value);
        2: if (row < RANGE_BINS - 1) set_cell(row + 1, doppler, value);
        3: if (row < RANGE_BINS - 1) set_cell(row + 1, doppler - 1, value);
        default: ;
      endcase
    end
  endfunction

  // Plain text dump read by the independent check
  function void dump(string path);
    int fd;
    logic [31:0] entry[4];
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "cannot write %s", path);
    $fdisplay(fd, "lh_cfar_dump");
    $fdisplay(fd, "m %0d", m);
    $fdisplay(fd, "frame_exp %0d", frame_exp);
    $fdisplay(fd, "mode %0d", cfg.os_mode);
    $fdisplay(fd, "k %0d", cfg.k);
    $fdisplay(fd, "guard_r %0d", cfg.guard_r);
    $fdisplay(fd, "train_r %0d", cfg.train_r);
    $fdisplay(fd, "guard_d %0d", cfg.guard_d);
    $fdisplay(fd, "train_d %0d", cfg.train_d);
    $fdisplay(fd, "alpha_r %0d", cfg.alpha_r);
    $fdisplay(fd, "alpha_d %0d", cfg.alpha_d);
    $fdisplay(fd, "min_range %0d", cfg.min_range);
    $fdisplay(fd, "max_range %0d", cfg.max_range);
    $fdisplay(fd, "det_cap %0d", cfg.det_cap);
    for (int row = 0; row < RANGE_BINS; row++) begin
      string line;
      line = $sformatf("row %0d", row);
      for (int d = 0; d < m; d++) line = {line, $sformatf(" %h", cells[row*m+d])};
      $fdisplay(fd, "%s", line);
    end
    $fdisplay(fd, "found %0d", dets.size());
    foreach (dets[index]) begin
      lh_cfar_model::entry_words(dets[index], entry);
      $fdisplay(fd, "det %0d %0d %h %h %h", dets[index].row, dets[index].doppler, entry[1],
                entry[2], entry[3]);
    end
    $fdisplay(fd, "end");
    $fclose(fd);
  endfunction

  // Case file in the dump format (fill, row and cell lines, hand-written detections)
  function bit read_case(string path);
    int fd;
    string line;
    string key;
    int value;
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      void'($sscanf(line, "%s", key));
      case (key)
        "m": begin
          void'($sscanf(line, "%s %d", key, value));
          set_flen((value == 128) ? FLEN_128 : (value == 256) ? FLEN_256 : FLEN_512);
          cells = new[RANGE_BINS * m];
        end
        "frame_exp": begin
          void'($sscanf(line, "%s %d", key, value));
          frame_exp = EXP_W'(value);
        end
        "mode": begin
          void'($sscanf(line, "%s %d", key, value));
          cfg.os_mode = value[0];
        end
        "k": begin
          void'($sscanf(line, "%s %d", key, value));
          cfg.k = 5'(value);
        end
        "guard_r": begin
          void'($sscanf(line, "%s %d", key, value));
          cfg.guard_r = 2'(value);
        end
        "train_r": begin
          void'($sscanf(line, "%s %d", key, value));
          cfg.train_r = 3'(value);
        end
        "guard_d": begin
          void'($sscanf(line, "%s %d", key, value));
          cfg.guard_d = 3'(value);
        end
        "train_d": begin
          void'($sscanf(line, "%s %d", key, value));
          cfg.train_d = 4'(value);
        end
        "alpha_r": begin
          void'($sscanf(line, "%s %d", key, value));
          cfg.alpha_r = ALPHA_W'(value);
        end
        "alpha_d": begin
          void'($sscanf(line, "%s %d", key, value));
          cfg.alpha_d = ALPHA_W'(value);
        end
        "min_range": begin
          void'($sscanf(line, "%s %d", key, value));
          cfg.min_range = RANGE_W'(value);
        end
        "max_range": begin
          void'($sscanf(line, "%s %d", key, value));
          cfg.max_range = RANGE_W'(value);
        end
        "det_cap": begin
          void'($sscanf(line, "%s %d", key, value));
          cfg.det_cap = DET_CAP_W'(value);
        end
        "fill": begin
          logic [31:0] pattern;
          void'($sscanf(line, "%s %h", key, pattern));
          foreach (cells[index]) cells[index] = pattern;
        end
        "cell": begin
          int row;
          int doppler;
          logic [31:0] pattern;
          void'($sscanf(line, "%s %d %d %h", key, row, doppler, pattern));
          cells[row*m+doppler] = pattern;
        end
        "found": void'($sscanf(line, "%s %d", key, case_found));
        "det": begin
          int row;
          int doppler;
          logic [31:0] words[3];
          void'($sscanf(
              line, "%s %d %d %h %h %h", key, row, doppler, words[0], words[1], words[2]
          ));
          case_dets.push_back((32'(doppler) << 16) | 32'(row));
          foreach (words[word]) case_dets.push_back(words[word]);
        end
        default: ;
      endcase
    end
    $fclose(fd);
    return (cells.size() > 0);
  endfunction
endclass
