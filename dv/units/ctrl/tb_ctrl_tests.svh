// Stimulus and directed checks of tb_ctrl

localparam logic [3:0] STRB_ALL = 4'b1111;
localparam logic [31:0] CTRL_COMMIT_BIT = 32'(1) << CTRL_COMMIT;
localparam logic [31:0] CTRL_ABORT_BIT = 32'(1) << CTRL_ABORT;
localparam logic [31:0] CTRL_CLEAR_BIT = 32'(1) << CTRL_CYCLES_CLEAR;

// Every input is driven one time unit after the rising edge
task automatic tick(int n = 1);
  repeat (n) begin
    @(posedge clk);
    #1;
  end
endtask

task automatic apb_access(input bit write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [31:0] data, input logic [3:0] strobe,
                          output logic [31:0] rdata, output bit err);
  int waits = 0;
  psel = 1'b1;
  penable = 1'b0;
  pwrite = write;
  paddr = addr;
  pwdata = write ? data : $urandom;
  pstrb = write ? strobe : 4'b0000;
  tick();
  penable = 1'b1;
  #1;
  while (!pready) begin
    tick();
    #1;
    waits++;
    if (waits > 500) begin
      fail($sformatf("APB access to %h never completed", addr));
      break;
    end
  end
  rdata = prdata;
  err   = pslverr;
  tick();
  psel = 1'b0;
  penable = 1'b0;
  pwrite = 1'b0;
endtask

task automatic apb_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
  logic [31:0] rdata;
  bit err;
  apb_access(1, addr, data, STRB_ALL, rdata, err);
  if (err) fail($sformatf("write %h to %h refused", data, addr));
endtask

task automatic apb_write_refused(logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                                 logic [3:0] strobe = STRB_ALL);
  logic [31:0] rdata;
  bit err;
  apb_access(1, addr, data, strobe, rdata, err);
  if (!err) fail($sformatf("write %h to %h (strobe %b) accepted", data, addr, strobe));
endtask

task automatic apb_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
  bit err;
  apb_access(0, addr, '0, '0, data, err);
  if (err) fail($sformatf("read of %h refused", addr));
endtask

task automatic apb_read_refused(logic [APB_ADDR_W-1:0] addr);
  logic [31:0] data;
  bit err;
  apb_access(0, addr, '0, '0, data, err);
  if (!err) fail($sformatf("read of %h accepted", addr));
endtask

task automatic expect_read(logic [APB_ADDR_W-1:0] addr, logic [31:0] expected, string what);
  logic [31:0] data;
  apb_read(addr, data);
  if (data !== expected) fail($sformatf("%s: %h reads %h expected %h", what, addr, data, expected));
endtask

task automatic do_reset(int cycles = 4);
  rst_n = 1'b0;
  psel = 1'b0;
  penable = 1'b0;
  tick(cycles);
  rst_n = 1'b1;
endtask

// Framer side
task automatic see_start();
  port_start = 1'b1;
  tick();
  port_start = 1'b0;
endtask

// The framer's frame start for the start seen at the port, once that start is
// taken and its first sample has waited lag cycles in the skew FIFOs. Returns
// the context, or -1 for a skipped frame and -2 for a cancelled start.
task automatic framer_start(output int ctx, input int lag = PORT_LEAD);
  while (m_port_pending) tick();
  if (!m_start_open) begin
    ctx = -2;
    return;
  end
  while (cycle < m_start_cycle + longint'(lag)) tick();
  ctx = m_held_free ? m_held_ctx : -1;
  frame_start = 1'b1;
  tick();
  frame_start = 1'b0;
endtask

task automatic start_frame(output int ctx, input int lag = PORT_LEAD);
  if (!m_port_pending && !m_start_open) see_start();
  framer_start(ctx, lag);
  if (ctx == -2) fail("frame start cancelled");
endtask

// A start seen at the port in T and cancelled in T + 1 by an ABORT whose
// access cycle is T. Returns in T + 1.
task automatic cancel_start();
  fork
    apb_write(REG_CTRL, CTRL_ABORT_BIT);
    begin
      tick();
      see_start();
    end
  join
  if (port_cancel !== 1'b1) fail("start at the port not cancelled by the ABORT");
endtask

task automatic end_frame(int ctx);
  frame_end = 1'b1;
  frame_end_ctx = CTX_W'(ctx);
  tick();
  frame_end = 1'b0;
endtask

longint unsigned last_header_cycle;
longint unsigned latency_end_cycle;

// One header response. The frame latency ends at the list header, or at the
// map header in a build without the detector.
task automatic header_done(bit list, int ctx);
  if (list == CFAR_EN) latency_end_cycle = cycle;
  last_header_cycle = cycle;
  if (list) begin
    list_hdr_done = 1'b1;
    list_hdr_done_ctx = CTX_W'(ctx);
  end else begin
    map_hdr_done = 1'b1;
    map_hdr_done_ctx = CTX_W'(ctx);
  end
  tick();
  map_hdr_done  = 1'b0;
  list_hdr_done = 1'b0;
endtask

// Acknowledge the headers of a context, the map header first unless asked
task automatic finish_headers(int ctx, int gap = 0, bit list_first = 0);
  if (list_first && CFAR_EN) begin
    header_done(1, ctx);
    if (MAP_EXPORT_EN) begin
      tick(gap);
      header_done(0, ctx);
    end
  end else begin
    if (MAP_EXPORT_EN) begin
      header_done(0, ctx);
      tick(gap);
    end
    if (CFAR_EN) header_done(1, ctx);
  end
endtask

task automatic release_all();
  for (int c = 0; c < NUM_CTX; c++) if (m_live[c]) finish_headers(c);
  tick();
endtask

function automatic logic [31:0] frame_cfg_word(int flen, bit clutter, bit coef_en, bit coef_bank,
                                               bit win_en, bit win_bank);
  logic [31:0] w = '0;
  w[FCFG_FLEN_LSB+:2] = 2'(flen);
  w[FCFG_CLUTTER_EN] = clutter;
  w[FCFG_COEF_EN] = coef_en;
  w[FCFG_COEF_BANK] = coef_bank;
  w[FCFG_WIN_EN] = win_en;
  w[FCFG_WIN_BANK] = win_bank;
  return w;
endfunction

localparam logic [31:0] CFAR_CFG_FIELDS = 32'h0F77_31F1;
localparam logic [31:0] CFAR_CFG_RESET_WORD = 32'h0844_20C0;

// A legal CFAR_CFG word with random fields and random reserved bits
function automatic logic [31:0] random_cfar_cfg();
  int train_d = $urandom_range(8, 1);
  int k = $urandom_range(2 * train_d, 1);
  int guard_r = $urandom_range(2);
  int train_r = $urandom_range(4, 1);
  int guard_d = $urandom_range(4);
  logic [31:0] w = cfar_cfg_word($urandom_range(1), k, guard_r, train_r, guard_d, train_d);
  return w | ($urandom & ~CFAR_CFG_FIELDS);
endfunction

// Reset values of every register
task automatic test_reset_values();
  logic [31:0] data;
  logic [APB_ADDR_W-1:0] counters[] = '{
      REG_SYM_FRAMED,
      REG_SYM_DONE,
      REG_SYM_DROPPED,
      REG_FRAMES_SKIPPED,
      REG_REF_ERRORS,
      REG_AXI_ERRORS,
      REG_FRAME_SEQ,
      REG_LATENCY_LAST,
      REG_LATENCY_MAX,
      REG_CYCLES_HI,
      REG_XFORM_EN_LO,
      REG_XFORM_EN_HI,
      REG_DOPPLER_EN_LO,
      REG_DOPPLER_EN_HI,
      REG_CFAR_EN_LO,
      REG_CFAR_EN_HI
  };
  logic [15:0] scales[NUM_SCALES] = '{
      0,
      1448,
      3238,
      6636,
      13351,
      26742,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0
  };
  expect_read(REG_ID, 32'h4C48_0110, "ID");
  expect_read(REG_CTRL, 32'h0, "CTRL");
  expect_read(REG_STATUS, 32'h1, "STATUS");
  expect_read(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS");
  expect_read(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
  expect_read(REG_FRAME_CFG, 32'h2, "FRAME_CFG");
  expect_read(REG_RANGE_START, 32'h0, "RANGE_START");
  expect_read(REG_MARKER_OFFSET, 32'h0, "MARKER_OFFSET");
  expect_read(REG_CP_COUNT, 32'd56, "CP_COUNT");
  expect_read(REG_CG_CTRL, 32'h0, "CG_CTRL");
  for (int a = REG_CT_BASE_LO; a <= REG_CHAN_BASE_HI; a += 4) expect_read(12'(a), 32'h0, "base");
  expect_read(REG_CFAR_CFG, CFAR_CFG_RESET_WORD, "CFAR_CFG");
  expect_read(REG_CFAR_ALPHA, 32'h0100_0200, "CFAR_ALPHA");
  expect_read(REG_CFAR_RANGE, 32'h0000_FF00, "CFAR_RANGE");
  expect_read(REG_DET_CAP, 32'd256, "DET_CAP");
  expect_read(REG_COEF_ADDR, 32'h0, "COEF_ADDR");
  expect_read(REG_WIN_ADDR, 32'h0, "WIN_ADDR");
  for (int i = 0; i < NUM_SCALES; i++) begin
    expect_read(REG_SCALE_BASE + 12'(4 * i), 32'(scales[i]), "SCALE");
  end
  foreach (counters[i]) expect_read(counters[i], 32'h0, "counter");
  for (int i = 0; i < CP_TABLE_DEPTH; i++) begin
    expect_read(REG_CP_TABLE_BASE + 12'(4 * i), (i == 0) ? 32'd136 : 32'd72, "CP table");
  end
  apb_read(REG_CYCLES_LO, data);
  if (data == 0 || data > 32'(cycle)) fail($sformatf("CYCLES_LO %0d after reset", data));
endtask

// Every read-write field takes random legal values
task automatic test_read_write();
  for (int n = 0; n < 12; n++) begin
    logic [31:0] r = $urandom;
    apb_write(REG_CTRL, r & 32'h1);
    apb_write(REG_IRQ_ENABLE, $urandom);
    apb_write(REG_IRQ_STATUS, $urandom);
    apb_write(REG_FRAME_CFG, {r[31:17], r[16] && MAP_EXPORT_EN, r[15:2], 2'($urandom_range(2))});
    apb_write(REG_RANGE_START, {r[31:10], 10'($urandom_range(768))});
    apb_write(REG_MARKER_OFFSET, $urandom);
    apb_write(REG_CP_COUNT, {r[31:7], 7'($urandom_range(64, 1))});
    apb_write(REG_CG_CTRL, $urandom);
    for (int a = REG_CT_BASE_LO; a <= REG_CHAN_BASE_HI; a += 4) apb_write(12'(a), $urandom);
    apb_write(REG_CFAR_CFG, random_cfar_cfg());
    apb_write(REG_CFAR_ALPHA, $urandom);
    apb_write(REG_CFAR_RANGE, $urandom);
    apb_write(REG_DET_CAP, {r[31:11], 11'($urandom_range(1024, 1))});
    apb_write(REG_COEF_ADDR, $urandom);
    apb_write(REG_WIN_ADDR, $urandom);
    apb_write(REG_SCALE_BASE + 12'(4 * $urandom_range(15)), $urandom);
    apb_write(REG_CP_TABLE_BASE + 12'(4 * $urandom_range(63)), $urandom);
    for (int a = 0; a < 12'h210; a += 4) begin
      logic [31:0] data;
      if (reg_lookup(12'(a)).kind inside {K_NONE, K_COEF_DATA, K_WIN_DATA}) continue;
      apb_read(12'(a), data);
    end
  end

  // Field masks, checked directly
  apb_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  expect_read(REG_IRQ_ENABLE, 32'h3F, "IRQ_ENABLE mask");
  if (MAP_EXPORT_EN) begin
    apb_write(REG_FRAME_CFG, 32'hFFFF_FFFE);
    expect_read(REG_FRAME_CFG, 32'h1_3312, "FRAME_CFG mask");
  end else begin
    apb_write_refused(REG_FRAME_CFG, 32'hFFFF_FFFE);
    apb_write(REG_FRAME_CFG, 32'hFFFE_FFFE);
    expect_read(REG_FRAME_CFG, 32'h3312, "FRAME_CFG mask");
  end
  apb_write(REG_CHAN_BASE_LO, 32'hFFFF_FFFF);
  expect_read(REG_CHAN_BASE_LO, 32'hFFFF_F000, "CHAN_BASE_LO mask");
  apb_write(REG_CHAN_BASE_HI, 32'hFFFF_FFFF);
  expect_read(REG_CHAN_BASE_HI, 32'hFF, "CHAN_BASE_HI mask");
  if (chan_base !== 40'hFF_FFFF_F000) fail("o_chan_base does not follow the registers");
  apb_write(REG_CT_BASE_LO, 32'hFFFF_FFFF);
  expect_read(REG_CT_BASE_LO, 32'hFFFF_F000, "CT_BASE_LO mask");
  apb_write(REG_CT_BASE_HI, 32'hFFFF_FFFF);
  expect_read(REG_CT_BASE_HI, 32'hFF, "CT_BASE_HI mask");
  if (ct_base !== 40'hFF_FFFF_F000) fail("o_ct_base does not follow the registers");
  apb_write(REG_CFAR_CFG, ~CFAR_CFG_FIELDS | cfar_cfg_word(1, 16, 2, 4, 4, 8));
  expect_read(REG_CFAR_CFG, cfar_cfg_word(1, 16, 2, 4, 4, 8), "CFAR_CFG mask");
  apb_write(REG_COEF_ADDR, 32'hFFFF_FFFF);
  expect_read(REG_COEF_ADDR, 32'h0001_03FF, "COEF_ADDR mask");
  apb_write(REG_WIN_ADDR, 32'hFFFF_FFFF);
  expect_read(REG_WIN_ADDR, 32'h0001_01FF, "WIN_ADDR mask");
  apb_write(REG_CP_TABLE_BASE + 12'h0FC, 32'hFFFF_FF5A);
  expect_read(REG_CP_TABLE_BASE + 12'h0FC, 32'h5A, "CP table mask");
  if (cp_table[63] !== 8'h5A) fail("o_cp_table[63] does not follow the register");
  apb_write(REG_CTRL, 32'hFFFF_FFF1);
  expect_read(REG_CTRL, 32'h1, "CTRL enable");
  if (!enable) fail("o_enable low after ENABLE was set");
endtask

// CFAR_CFG limits, one field out of range at a time, and K against TRAIN_D of
// the same write in both modes
task automatic test_cfar_refusals();
  logic [31:0] good = cfar_cfg_word(1, 5, 1, 3, 2, 6);
  logic [31:0] bad[] = '{
      cfar_cfg_word(0, 12, 3, 4, 4, 8),
      cfar_cfg_word(0, 12, 2, 0, 4, 8),
      cfar_cfg_word(0, 12, 2, 5, 4, 8),
      cfar_cfg_word(0, 12, 2, 7, 4, 8),
      cfar_cfg_word(0, 12, 2, 4, 5, 8),
      cfar_cfg_word(0, 12, 2, 4, 7, 8),
      cfar_cfg_word(0, 1, 2, 4, 4, 0),
      cfar_cfg_word(0, 12, 2, 4, 4, 9),
      cfar_cfg_word(0, 12, 2, 4, 4, 15),
      cfar_cfg_word(0, 0, 2, 4, 4, 8),
      cfar_cfg_word(1, 0, 2, 4, 4, 8),
      cfar_cfg_word(0, 17, 2, 4, 4, 8),
      cfar_cfg_word(1, 31, 2, 4, 4, 8),
      cfar_cfg_word(1, 3, 0, 1, 0, 1),
      cfar_cfg_word(0, 13, 2, 4, 4, 6)
  };
  apb_write(REG_CFAR_CFG, good);
  foreach (bad[i]) begin
    apb_write_refused(REG_CFAR_CFG, bad[i]);
    apb_write_refused(REG_CFAR_CFG, bad[i] | ~CFAR_CFG_FIELDS);
  end
  expect_read(REG_CFAR_CFG, good, "CFAR_CFG after refusals");

  // Limits that pass
  apb_write(REG_CFAR_CFG, cfar_cfg_word(1, 2, 0, 1, 0, 1));
  apb_write(REG_CFAR_CFG, cfar_cfg_word(0, 1, 0, 1, 0, 1));
  apb_write(REG_CFAR_CFG, cfar_cfg_word(1, 16, 2, 4, 4, 8));
  apb_write(REG_CFAR_CFG, cfar_cfg_word(0, 12, 2, 4, 4, 6));
  expect_read(REG_CFAR_CFG, cfar_cfg_word(0, 12, 2, 4, 4, 6), "CFAR_CFG limit");
  apb_write(REG_CFAR_CFG, CFAR_CFG_RESET_WORD);
endtask

// Every refusal, each followed by a read that shows nothing changed
task automatic test_refusals();
  logic [APB_ADDR_W-1:0] unmapped[] = '{
      12'h028,
      12'h02C,
      12'h070,
      12'h07C,
      12'h0E4,
      12'h208,
      12'h2FC,
      12'hFFC,
      12'h006,
      12'h001
  };
  logic [APB_ADDR_W-1:0] read_only[] = '{
      REG_ID,
      REG_STATUS,
      REG_SYM_FRAMED,
      REG_SYM_DONE,
      REG_SYM_DROPPED,
      REG_FRAMES_SKIPPED,
      REG_REF_ERRORS,
      REG_AXI_ERRORS,
      REG_FRAME_SEQ,
      REG_LATENCY_LAST,
      REG_LATENCY_MAX,
      REG_CYCLES_LO,
      REG_CYCLES_HI,
      REG_XFORM_EN_LO,
      REG_XFORM_EN_HI,
      REG_DOPPLER_EN_LO,
      REG_DOPPLER_EN_HI,
      REG_CFAR_EN_LO,
      REG_CFAR_EN_HI
  };
  logic [APB_ADDR_W-1:0] strobed[] = '{
      REG_CTRL,
      REG_IRQ_STATUS,
      REG_IRQ_ENABLE,
      REG_FRAME_CFG,
      REG_RANGE_START,
      REG_MARKER_OFFSET,
      REG_CP_COUNT,
      REG_CG_CTRL,
      REG_CT_BASE_LO,
      REG_LIST_BASE_HI,
      REG_CFAR_CFG,
      REG_CFAR_ALPHA,
      REG_DET_CAP,
      REG_COEF_ADDR,
      REG_COEF_DATA,
      REG_WIN_DATA,
      REG_SCALE_BASE + 12'h01C,
      REG_CP_TABLE_BASE + 12'h080
  };
  logic [31:0] data;
  int ctx;

  // Partial strobes
  apb_write(REG_IRQ_ENABLE, 32'h15);
  foreach (strobed[i]) begin
    for (int s = 0; s < 15; s++) apb_write_refused(strobed[i], 32'h0000_002A, 4'(s));
  end
  expect_read(REG_IRQ_ENABLE, 32'h15, "IRQ_ENABLE after partial writes");
  expect_read(REG_COEF_ADDR, 32'h0, "COEF_ADDR after partial table writes");

  // Unmapped and read-only
  foreach (unmapped[i]) begin
    apb_write_refused(unmapped[i], 32'hFFFF_FFFF);
    apb_read_refused(unmapped[i]);
  end
  foreach (read_only[i]) apb_write_refused(read_only[i], 32'hFFFF_FFFF);
  expect_read(REG_ID, 32'h4C48_0110, "ID after write");

  // Field values out of range, and the limits that pass
  apb_write_refused(REG_FRAME_CFG, frame_cfg_word(3, 1, 1, 1, 1, 1));
  expect_read(REG_FRAME_CFG, 32'h2, "FRAME_CFG after FLEN 3");
  apb_write_refused(REG_RANGE_START, 32'd769);
  apb_write_refused(REG_RANGE_START, 32'd1023);
  apb_write(REG_RANGE_START, 32'd768);
  expect_read(REG_RANGE_START, 32'd768, "RANGE_START limit");
  apb_write_refused(REG_CP_COUNT, 32'd0);
  apb_write_refused(REG_CP_COUNT, 32'd65);
  apb_write_refused(REG_CP_COUNT, 32'd127);
  expect_read(REG_CP_COUNT, 32'd56, "CP_COUNT after refusals");
  apb_write(REG_CP_COUNT, 32'd1);
  apb_write(REG_CP_COUNT, 32'd64);
  expect_read(REG_CP_COUNT, 32'd64, "CP_COUNT limit");
  apb_write_refused(REG_DET_CAP, 32'd0);
  apb_write_refused(REG_DET_CAP, 32'd1025);
  apb_write(REG_DET_CAP, 32'd1024);
  apb_write(REG_DET_CAP, 32'd1);
  expect_read(REG_DET_CAP, 32'd1, "DET_CAP limit");
  test_cfar_refusals();

  // Run settings while the framer runs
  framer_running = 1'b1;
  tick();
  apb_write_refused(REG_MARKER_OFFSET, 32'h1234);
  apb_write_refused(REG_CP_COUNT, 32'd10);
  apb_write_refused(REG_CP_TABLE_BASE, 32'd99);
  apb_write_refused(REG_CP_TABLE_BASE + 12'h0FC, 32'd99);
  expect_read(REG_MARKER_OFFSET, 32'h0, "MARKER_OFFSET while running");
  expect_read(REG_CP_TABLE_BASE, 32'd136, "CP table while running");
  framer_running = 1'b0;
  tick();
  apb_write(REG_MARKER_OFFSET, 32'h1234);
  apb_write(REG_CP_TABLE_BASE, 32'd99);

  // Buffer bases while a context is live
  start_frame(ctx);
  for (int a = REG_CT_BASE_LO; a <= REG_CHAN_BASE_HI; a += 4) begin
    apb_write_refused(12'(a), 32'hABCD_E000);
  end
  finish_headers(ctx);
  tick();
  for (int a = REG_CT_BASE_LO; a <= REG_CHAN_BASE_HI; a += 4) apb_write(12'(a), 32'hABCD_E0FF);
  expect_read(REG_MAP_BASE_LO, 32'hABCD_E000, "MAP_BASE_LO");
  expect_read(REG_MAP_BASE_HI, 32'hFF, "MAP_BASE_HI");
endtask

// Refusals are decided in the setup phase. A base write is refused when a
// frame starts at the port in its setup cycle, because that frame holds its
// context from the access cycle. A run setting follows the framer state of
// the setup cycle.
task automatic test_setup_decision();
  logic [31:0] rdata;
  bit err;
  int ctx;
  fork
    apb_access(1, REG_CT_BASE_LO, 32'h1234_5000, STRB_ALL, rdata, err);
    start_frame(ctx);
  join
  if (!err) fail("base write accepted with a frame start at the port in its setup cycle");
  release_all();
  expect_read(REG_CT_BASE_LO, 32'h0, "CT_BASE_LO after a refused write");

  // Framer starts in the access cycle
  fork
    apb_access(1, REG_MARKER_OFFSET, 32'h0077, STRB_ALL, rdata, err);
    begin
      tick();
      framer_running = 1'b1;
    end
  join
  if (err) fail("run setting refused although the framer was idle in the setup cycle");

  // Framer stops in the access cycle
  fork
    apb_access(1, REG_CP_COUNT, 32'd9, STRB_ALL, rdata, err);
    begin
      tick();
      framer_running = 1'b0;
    end
  join
  if (!err) fail("run setting accepted although the framer ran in the setup cycle");
  expect_read(REG_MARKER_OFFSET, 32'h0077, "MARKER_OFFSET");
  expect_read(REG_CP_COUNT, 32'd56, "CP_COUNT");
endtask

task automatic table_access(bit window, bit bank, bit write, bit expect_ok);
  logic [31:0] data;
  bit err;
  apb_write(window ? REG_WIN_ADDR : REG_COEF_ADDR, {15'd0, bank, 6'd0, 10'($urandom_range(500))});
  apb_access(write, window ? REG_WIN_DATA : REG_COEF_DATA, $urandom, STRB_ALL, data, err);
  if (err == expect_ok) begin
    fail($sformatf(
         "%s bank %0d %s %s",
         window ? "window" : "coefficient",
         bank,
         write ? "write" : "read",
         expect_ok ? "refused" : "accepted"
         ));
  end
endtask

// Table banks in use, in each of the three states (DR11)
task automatic test_tables();
  int ctx;
  logic [31:0] data;

  // Bursts with auto-increment and wrap, then read back
  apb_write(REG_COEF_ADDR, 32'h0001_03FE);
  for (int i = 0; i < 4; i++) apb_write(REG_COEF_DATA, 32'hBEE0 + 32'(i));
  expect_read(REG_COEF_ADDR, 32'h0001_0002, "COEF_ADDR after wrap");
  apb_write(REG_COEF_ADDR, 32'h0001_03FE);
  for (int i = 0; i < 4; i++) expect_read(REG_COEF_DATA, 32'hBEE0 + 32'(i), "coefficient");
  apb_write(REG_WIN_ADDR, 32'h0000_01FF);
  for (int i = 0; i < 3; i++) apb_write(REG_WIN_DATA, 32'hFFFF_0A50 + 32'(i));
  apb_write(REG_WIN_ADDR, 32'h0000_01FF);
  for (int i = 0; i < 3; i++) expect_read(REG_WIN_DATA, 32'h0A50 + 32'(i), "window");

  // A live context uses coefficient bank 1 and window bank 0
  apb_write(REG_FRAME_CFG, frame_cfg_word(1, 0, 1, 1, 1, 0));
  apb_write(REG_CTRL, CTRL_COMMIT_BIT);
  start_frame(ctx);
  for (int w = 0; w < 2; w++) begin
    table_access(0, 1, w, 0);
    table_access(0, 0, w, 1);
    table_access(1, 0, w, 0);
    table_access(1, 1, w, 1);
  end

  // Enables off in the live snapshot leave both banks free
  release_all();
  apb_write(REG_FRAME_CFG, frame_cfg_word(1, 0, 0, 1, 0, 0));
  apb_write(REG_CTRL, CTRL_COMMIT_BIT);
  start_frame(ctx);
  for (int w = 0; w < 2; w++) begin
    table_access(0, 1, w, 1);
    table_access(1, 0, w, 1);
  end
  release_all();

  // The pending configuration selects coefficient bank 0 and window bank 1
  apb_write(REG_FRAME_CFG, frame_cfg_word(1, 0, 1, 0, 1, 1));
  table_access(0, 0, 1, 1);
  apb_write(REG_CTRL, CTRL_COMMIT_BIT);
  for (int w = 0; w < 2; w++) begin
    table_access(0, 0, w, 0);
    table_access(0, 1, w, 1);
    table_access(1, 1, w, 0);
    table_access(1, 0, w, 1);
  end

  // The committed configuration while the framer runs
  start_frame(ctx);
  release_all();
  table_access(0, 0, 1, 1);
  framer_running = 1'b1;
  tick();
  for (int w = 0; w < 2; w++) begin
    table_access(0, 0, w, 0);
    table_access(0, 1, w, 1);
    table_access(1, 1, w, 0);
    table_access(1, 0, w, 1);
  end
  framer_running = 1'b0;
  tick();
  table_access(0, 0, 0, 1);
  table_access(1, 1, 0, 1);
endtask

// COMMIT before, in the cycle of and after a frame start
task automatic test_commit();
  int ctx;
  logic [31:0] data;

  // Before. The committed copy changes at the frame start seen at the port.
  apb_write(REG_FRAME_CFG, frame_cfg_word(0, 0, 0, 0, 0, 0));
  if (next_flen !== FLEN_512) fail("o_next_flen moved before COMMIT");
  apb_write(REG_CTRL, CTRL_COMMIT_BIT);
  expect_read(REG_CTRL, 32'h2, "CTRL with COMMIT pending");
  expect_read(REG_STATUS, 32'h5, "STATUS with COMMIT pending");
  if (next_flen !== FLEN_512) fail("o_next_flen moved before the frame start");
  see_start();
  if (next_flen !== FLEN_128) fail("o_next_flen does not show the commit after the port start");
  start_frame(ctx);
  if (ctx_cfg[ctx].flen !== FLEN_128) fail("frame after COMMIT did not take the new FLEN");
  expect_read(REG_CTRL, 32'h0, "CTRL after the commit was applied");

  // In the cycle of a frame start
  apb_write(REG_FRAME_CFG, frame_cfg_word(1, 0, 0, 0, 0, 0));
  fork
    apb_write(REG_CTRL, CTRL_COMMIT_BIT);
    begin
      tick();
      start_frame(ctx);
    end
  join
  if (ctx_cfg[ctx].flen !== FLEN_128) fail("COMMIT in the frame-start cycle applied at once");
  expect_read(REG_CTRL, 32'h2, "COMMIT still pending");
  start_frame(ctx);
  if (ctx_cfg[ctx].flen !== FLEN_256) fail("COMMIT not applied at the following frame start");
  release_all();

  // After a frame start, and a skipped frame start applies it too
  apb_write(REG_FRAME_CFG, frame_cfg_word(2, 1, 0, 0, 0, 0));
  start_frame(ctx);
  apb_write(REG_CTRL, CTRL_COMMIT_BIT);
  if (ctx_cfg[ctx].flen !== FLEN_256) fail("commit after the frame start changed its snapshot");
  start_frame(ctx);
  if (ctx_cfg[ctx].flen !== FLEN_512 || !ctx_cfg[ctx].clutter_en) fail("commit after frame start");
  apb_write(REG_FRAME_CFG, frame_cfg_word(0, 0, 0, 0, 0, 0));
  apb_write(REG_CTRL, CTRL_COMMIT_BIT);
  start_frame(ctx);
  start_frame(ctx);
  if (ctx != -1) fail("a fourth frame found a free context");
  if (next_flen !== FLEN_128) fail("a skipped frame start did not apply the commit");
  release_all();
endtask

// Make RANGE_START the committed value, with nothing pending
task automatic commit_range(int value);
  int ctx;
  apb_write(REG_RANGE_START, 32'(value));
  apb_write(REG_CTRL, CTRL_COMMIT_BIT);
  start_frame(ctx);
  if (ctx_cfg[ctx].range_start !== 10'(value)) fail("RANGE_START not committed");
  release_all();
endtask

// COMMIT against the frame start seen at the port in cycle T. The access
// cycle of the COMMIT sweeps T - 3 to T + 3 and the framer's frame start
// comes 2 to 7 cycles after T, as the skew FIFOs make it. A COMMIT before T
// applies to the frame, one in T or later to the next frame.
task automatic test_commit_port();
  int lags[] = '{2, 3, 7};
  int ctx;
  int first_ctx;
  foreach (lags[i]) begin
    for (int offset = -3; offset <= 3; offset++) begin
      commit_range(20);
      apb_write(REG_RANGE_START, 32'd7);
      fork
        begin
          tick(3 + offset);
          apb_write(REG_CTRL, CTRL_COMMIT_BIT);
        end
        begin
          tick(4);
          see_start();
          tick(lags[i] - 1);
          start_frame(ctx);
        end
      join
      if (ctx_cfg[ctx].range_start !== ((offset < 0) ? 10'd7 : 10'd20)) begin
        fail($sformatf("COMMIT at T%s%0d, frame start at T+%0d: RANGE_START %0d",
                       (offset < 0) ? "-" : "+", (offset < 0) ? -offset : offset, lags[i],
                       ctx_cfg[ctx].range_start));
      end
      expect_read(REG_CTRL, (offset < 0) ? 32'h0 : 32'h2, "COMMIT after the frame start");
      first_ctx = ctx;
      start_frame(ctx);
      if (ctx_cfg[ctx].range_start !== 10'd7) fail("frame after the COMMIT did not take it");
      if (ctx_cfg[first_ctx].range_start !== ((offset < 0) ? 10'd7 : 10'd20)) begin
        fail("snapshot changed by the next frame start");
      end
      release_all();
    end
  end

  // A write between T and the framer's frame start belongs to the next commit
  commit_range(20);
  apb_write(REG_RANGE_START, 32'd7);
  apb_write(REG_CTRL, CTRL_COMMIT_BIT);
  see_start();
  expect_read(REG_CTRL, 32'h0, "COMMIT after the port start");
  apb_write(REG_RANGE_START, 32'd9);
  start_frame(ctx);
  if (ctx_cfg[ctx].range_start !== 10'd7) fail("write after T leaked into the frame");
  start_frame(ctx);
  if (ctx_cfg[ctx].range_start !== 10'd7) fail("write after T applied without COMMIT");
  expect_read(REG_RANGE_START, 32'd9, "shadow RANGE_START");
  release_all();

  // A start that an ABORT cancels leaves the commit pending, with the writes
  // made since
  commit_range(20);
  apb_write(REG_RANGE_START, 32'd7);
  apb_write(REG_CTRL, CTRL_COMMIT_BIT);
  cancel_start();
  expect_read(REG_CTRL, 32'h2, "COMMIT after a cancelled start");
  apb_write(REG_RANGE_START, 32'd11);
  start_frame(ctx);
  if (ctx_cfg[ctx].range_start !== 10'd11) fail("cancelled start lost the commit");
  expect_read(REG_CTRL, 32'h0, "COMMIT after the frame start");
  release_all();

  // Without a commit pending a cancelled start changes nothing
  cancel_start();
  expect_read(REG_CTRL, 32'h0, "CTRL after a cancelled start");
  start_frame(ctx);
  if (ctx_cfg[ctx].range_start !== 10'd11) fail("RANGE_START after a cancelled start");
  release_all();
endtask

// Table banks between T and the framer's frame start. The committed copy is
// the one staged at T, and the shadow written since is not pending.
task automatic test_commit_banks();
  int ctx;
  apb_write(REG_FRAME_CFG, frame_cfg_word(1, 0, 1, 1, 1, 0));
  apb_write(REG_CTRL, CTRL_COMMIT_BIT);
  framer_running = 1'b1;
  see_start();
  apb_write(REG_FRAME_CFG, frame_cfg_word(1, 0, 1, 0, 1, 1));
  for (int w = 0; w < 2; w++) begin
    table_access(0, 1, w, 0);
    table_access(0, 0, w, 1);
    table_access(1, 0, w, 0);
    table_access(1, 1, w, 1);
  end
  start_frame(ctx);
  if (!ctx_cfg[ctx].coef_bank || ctx_cfg[ctx].win_bank) fail("banks of the staged commit");

  // Cancelled start: the staged banks are free again and the shadow's are
  // pending
  release_all();
  apb_write(REG_FRAME_CFG, frame_cfg_word(1, 0, 0, 0, 0, 0));
  apb_write(REG_CTRL, CTRL_COMMIT_BIT);
  start_frame(ctx);
  release_all();
  apb_write(REG_FRAME_CFG, frame_cfg_word(1, 0, 1, 1, 1, 0));
  apb_write(REG_CTRL, CTRL_COMMIT_BIT);
  table_access(0, 1, 1, 0);
  cancel_start();
  apb_write(REG_FRAME_CFG, frame_cfg_word(1, 0, 1, 0, 1, 1));
  for (int w = 0; w < 2; w++) begin
    table_access(0, 1, w, 1);
    table_access(0, 0, w, 0);
    table_access(1, 0, w, 1);
    table_access(1, 1, w, 0);
  end
  framer_running = 1'b0;
  start_frame(ctx);
  release_all();
endtask

// COMMIT pending at a start in T that an ABORT cancels in T + 1. COMMIT and
// COMMIT_PENDING read 1 from the cancel cycle on, and the next start that is
// not cancelled applies the commit and reads 0 from T + 1. A read set up in
// the cancelled start's T cannot be made, because the ABORT has its access
// cycle there.
task automatic test_cancel_commit();
  logic [APB_ADDR_W-1:0] addr[2] = '{REG_CTRL, REG_STATUS};
  int ctx;
  logic [31:0] data;
  logic [31:0] seq;
  logic [31:0] expected;
  foreach (addr[a]) begin
    for (int offset = 0; offset < 3; offset++) begin
      commit_range(20);
      apb_write(REG_RANGE_START, 32'd7);
      apb_write(REG_CTRL, CTRL_COMMIT_BIT);
      apb_read(REG_FRAME_SEQ, seq);

      // Cancelled, read set up in T + 1 to T + 3
      fork
        begin
          apb_write(REG_CTRL, CTRL_ABORT_BIT);
          tick(offset);
          apb_read(addr[a], data);
        end
        begin
          tick();
          see_start();
          if (port_cancel !== 1'b1) fail("start at the port not cancelled by the ABORT");
        end
      join
      expected = (addr[a] == REG_CTRL) ? 32'h2 : 32'h5;
      if (data !== expected) begin
        fail($sformatf("%s set up in T + %0d of a cancelled start reads %h expected %h",
                       (addr[a] == REG_CTRL) ? "CTRL" : "STATUS", offset + 1, data, expected));
      end
      expect_read(REG_FRAME_SEQ, seq, "FRAME_SEQ after a cancelled start");
      expect_read(REG_STATUS, 32'h5, "STATUS after a cancelled start");

      // Next start, read set up in T to T + 2
      fork
        see_start();
        begin
          tick(offset);
          apb_read(addr[a], data);
        end
      join
      if (addr[a] == REG_CTRL) expected = (offset == 0) ? 32'h2 : 32'h0;
      else expected = (offset == 0) ? 32'h5 : (offset == 1) ? 32'h1 : 32'h10;
      if (data !== expected) begin
        fail($sformatf("%s set up in T + %0d of the next start reads %h expected %h",
                       (addr[a] == REG_CTRL) ? "CTRL" : "STATUS", offset, data, expected));
      end
      framer_start(ctx);
      if (ctx != 0) fail("the start after a cancelled one took no context");
      else if (ctx_cfg[ctx].range_start !== 10'd7)
        fail("the commit of a cancelled start not applied");
      expect_read(REG_CTRL, 32'h0, "CTRL after the commit was applied");
      release_all();
    end
  end
endtask

// All three contexts live, whatever was live before
task automatic fill_contexts();
  int ctx;
  while (!(m_live[0] && m_live[1] && m_live[2])) start_frame(ctx);
endtask

// The last header of a context a number of cycles after a start at the port
// in T, with a read set up in T + offset
task automatic release_at_start(int release_ctx, int delay, logic [APB_ADDR_W-1:0] addr, int offset,
                                output logic [31:0] data);
  if (MAP_EXPORT_EN && CFAR_EN) header_done(0, release_ctx);
  fork
    begin
      tick(delay);
      header_done(CFAR_EN, release_ctx);
    end
    see_start();
    begin
      tick(offset);
      apb_read(addr, data);
    end
  join
endtask

// The start in T is judged on the contexts released by the end of T. A
// context released in T is taken; one released in T + 1 is not, the frame is
// skipped and counted in FRAMES_SKIPPED in T + 1, and it takes a sequence
// number all the same.
task automatic test_ctx_decision();
  logic [APB_ADDR_W-1:0] addr[2] = '{REG_FRAMES_SKIPPED, REG_FRAME_SEQ};
  int ctx;
  logic [31:0] data;
  logic [31:0] seq;
  logic [31:0] skipped;
  logic [31:0] expected;
  foreach (addr[a]) begin
    for (int offset = 1; offset <= 2; offset++) begin
      string what = $sformatf("%s set up in T + %0d", (a == 0) ? "FRAMES_SKIPPED" : "FRAME_SEQ",
                              offset);
      fill_contexts();
      apb_read(REG_FRAME_SEQ, seq);
      apb_read(REG_FRAMES_SKIPPED, skipped);

      // Released in T
      release_at_start(1, 0, addr[a], offset, data);
      expected = (a == 0) ? skipped : (offset == 1) ? seq : seq + 1;
      if (data !== expected)
        fail($sformatf("%s, release in T: %0d expected %0d", what, data, expected));
      framer_start(ctx);
      if (ctx != 1 || !ctx_free || ctx_next !== 2'd1) begin
        fail("context released in the start cycle not taken");
      end else if (ctx_cfg[1].seq !== seq + 1) begin
        fail($sformatf("sequence number %0d expected %0d", ctx_cfg[1].seq, seq + 1));
      end
      expect_read(REG_STATUS, 32'h70, "STATUS after the release in T");

      // Released in T + 1
      release_at_start(1, 1, addr[a], offset, data);
      if (a == 0) expected = (offset == 1) ? skipped : skipped + 1;
      else expected = (offset == 1) ? seq + 1 : seq + 2;
      if (data !== expected) begin
        fail($sformatf("%s, release in T + 1: %0d expected %0d", what, data, expected));
      end
      framer_start(ctx);
      if (ctx != -1 || ctx_free) fail("context released after the start cycle taken");
      expect_read(REG_STATUS, 32'h50, "STATUS after the release in T + 1");
      expect_read(REG_FRAMES_SKIPPED, skipped + 1, "FRAMES_SKIPPED after the skipped frame");
      expect_read(REG_FRAME_SEQ, seq + 2, "FRAME_SEQ after the skipped frame");

      // The released context goes to the next start
      start_frame(ctx);
      if (ctx != 1 || !ctx_free || ctx_next !== 2'd1) fail("released context not taken later");
      else if (ctx_cfg[1].seq !== seq + 3) fail("sequence number after a skipped frame");
      release_all();
    end
  end
endtask

// Base writes against a start at the port in T. Set up in T - 1 a write is
// accepted and applies to that frame, set up in T or T + 1 it is refused, and
// set up in T + 1 after an ABORT cancelled the start it is accepted.
task automatic test_base_start();
  int ctx;
  logic [31:0] rdata;
  bit err;

  fork
    apb_access(1, REG_MAP_BASE_LO, 32'h1111_1000, STRB_ALL, rdata, err);
    begin
      tick();
      see_start();
    end
  join
  framer_start(ctx);
  if (err) fail("base write set up in T - 1 refused");
  if (map_base !== 40'h00_1111_1000) fail("base write set up in T - 1 not applied");
  release_all();

  for (int offset = 0; offset <= 1; offset++) begin
    fork
      begin
        tick(offset);
        apb_access(1, REG_MAP_BASE_LO, 32'h2222_2000, STRB_ALL, rdata, err);
      end
      see_start();
    join
    framer_start(ctx);
    if (!err) fail($sformatf("base write set up in T + %0d accepted", offset));
    release_all();
    expect_read(REG_MAP_BASE_LO, 32'h1111_1000, "MAP_BASE_LO after a refused write");
  end

  cancel_start();
  apb_access(1, REG_MAP_BASE_LO, 32'h3333_3000, STRB_ALL, rdata, err);
  if (err) fail("base write set up in T + 1 of a cancelled start refused");
  expect_read(REG_MAP_BASE_LO, 32'h3333_3000, "MAP_BASE_LO after a cancelled start");
  expect_read(REG_STATUS, 32'h1, "STATUS after a cancelled start");
endtask

// STATUS.CTX_LIVE and FRAME_SEQ show a frame from T + 2, however long its
// first sample waits in the skew FIFOs
task automatic test_start_visible();
  logic [APB_ADDR_W-1:0] addr[2] = '{REG_STATUS, REG_FRAME_SEQ};
  int lags[2] = '{PORT_LEAD, 9};
  int ctx;
  logic [31:0] data;
  logic [31:0] seq;
  logic [31:0] expected;
  start_frame(ctx);
  release_all();
  framer_running = 1'b1;
  foreach (addr[a]) begin
    foreach (lags[l]) begin
      for (int offset = 0; offset <= 3; offset++) begin
        apb_read(REG_FRAME_SEQ, seq);
        fork
          see_start();
          begin
            tick(offset);
            apb_read(addr[a], data);
          end
        join
        if (a == 0) expected = (offset < 2) ? 32'h2 : 32'h12;
        else expected = (offset < 2) ? seq : seq + 1;
        if (data !== expected) begin
          fail($sformatf("%s set up in T + %0d, frame start in T + %0d: %h expected %h",
                         (a == 0) ? "STATUS" : "FRAME_SEQ", offset, lags[l], data, expected));
        end
        framer_start(ctx, lags[l]);
        release_all();
      end
    end
  end
  framer_running = 1'b0;
endtask

// Snapshots of random configurations in every context
task automatic test_snapshots();
  int ctx;
  lh_ctx_cfg_t written[NUM_CTX];
  for (int round = 0; round < 4; round++) begin
    for (int f = 0; f < NUM_CTX; f++) begin
      lh_ctx_cfg_t cfg;
      logic [31:0] w;
      w = $urandom;
      w[1:0] = 2'($urandom_range(2));
      w[FCFG_CHAN_EN] = w[FCFG_CHAN_EN] && MAP_EXPORT_EN;
      apb_write(REG_FRAME_CFG, w);
      apb_write(REG_RANGE_START, 32'($urandom_range(768)));
      for (int i = 0; i < NUM_SCALES; i++) apb_write(REG_SCALE_BASE + 12'(4 * i), $urandom);
      apb_write(REG_CFAR_CFG, random_cfar_cfg());
      apb_write(REG_CFAR_ALPHA, $urandom);
      apb_write(REG_CFAR_RANGE, $urandom);
      apb_write(REG_DET_CAP, 32'($urandom_range(1024, 1)));
      apb_write(REG_CTRL, CTRL_COMMIT_BIT);
      cfg = m_shadow;
      start_frame(ctx);
      if (ctx != f) fail($sformatf("frame %0d took context %0d", f, ctx));
      written[f] = cfg;
      if (ctx_cfg[ctx].range_start !== cfg.range_start || ctx_cfg[ctx].scale !== cfg.scale
          || ctx_cfg[ctx].cfar !== cfg.cfar) begin
        fail($sformatf("context %0d snapshot differs from the registers written", ctx));
      end
      if (ctx_cfg[ctx].seq !== m_seq) fail("snapshot sequence number");
      tick($urandom_range(5));
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      if (ctx_cfg[c].range_start !== written[c].range_start) begin
        fail($sformatf("context %0d snapshot changed while live", c));
      end
    end
    release_all();
  end
endtask

// Allocation, a frame start with no free context, release in any order. The
// framer sees the decision of its start on o_ctx_free and o_ctx_next.
task automatic test_contexts();
  int ctx;
  logic [31:0] seq;
  apb_read(REG_FRAME_SEQ, seq);
  apb_write(REG_IRQ_ENABLE, 32'h1 << IRQ_FRAME_DONE);
  for (int f = 0; f < NUM_CTX; f++) begin
    start_frame(ctx);
    if (!ctx_free || ctx_next !== CTX_W'(f) || ctx != f) fail("context taken out of order");
  end
  expect_read(REG_STATUS, 32'h70, "STATUS with three live contexts");
  start_frame(ctx);
  if (ctx != -1) fail("frame taken with no free context");
  if (ctx_free) fail("o_ctx_free high for a start with every context live");
  expect_read(REG_FRAME_SEQ, seq + 4, "FRAME_SEQ counts skipped frames");
  if (ctx_cfg[0].seq !== seq + 1 || ctx_cfg[2].seq !== seq + 3) fail("context sequence numbers");

  // Context 1 waits for both headers where both are built
  if (MAP_EXPORT_EN) begin
    map_hdr_done = 1'b1;
    map_hdr_done_ctx = 2'd1;
    tick();
    map_hdr_done = 1'b0;
    tick(3);
    if (CFAR_EN && !m_live[1]) fail("context released before its list header");
  end
  if (CFAR_EN) begin
    list_hdr_done = 1'b1;
    list_hdr_done_ctx = 2'd1;
    tick();
    list_hdr_done = 1'b0;
  end
  tick();
  if (ctx_free) fail("o_ctx_free changed without a start");
  expect_read(REG_IRQ_STATUS, 32'h1 << IRQ_FRAME_DONE | (MAP_EXPORT_EN ? 32'h2 : 32'h0),
              "FRAME_DONE");
  if (!irq) fail("o_irq low with FRAME_DONE enabled");
  apb_write(REG_IRQ_STATUS, 32'h3F);
  tick(2);
  if (irq) fail("o_irq high after clearing");
  start_frame(ctx);
  if (ctx != 1 || !ctx_free || ctx_next !== 2'd1) fail("new frame did not take context 1");

  // Contexts 2 and 0 released in one cycle
  if (MAP_EXPORT_EN && CFAR_EN) begin
    map_hdr_done = 1'b1;
    map_hdr_done_ctx = 2'd2;
    list_hdr_done = 1'b1;
    list_hdr_done_ctx = 2'd0;
    tick();
    map_hdr_done_ctx  = 2'd0;
    list_hdr_done_ctx = 2'd2;
    tick();
    map_hdr_done  = 1'b0;
    list_hdr_done = 1'b0;
  end else if (MAP_EXPORT_EN) begin
    map_hdr_done = 1'b1;
    map_hdr_done_ctx = 2'd2;
    tick();
    map_hdr_done = 1'b0;
    finish_headers(0);
  end else begin
    finish_headers(2);
    finish_headers(0);
  end
  tick();
  if (m_live[0] || m_live[2] || !m_live[1]) fail("release of contexts 0 and 2");
  expect_read(REG_STATUS, 32'h20, "STATUS after the release of contexts 0 and 2");
  start_frame(ctx);
  if (ctx != 0 || !ctx_free || ctx_next !== 2'd0) fail("lowest free context not taken");
  release_all();
  expect_read(REG_STATUS, 32'h1, "STATUS idle after release");
endtask

// Abort flags the frame being framed and clears ENABLE
task automatic test_abort();
  int ctx;
  int other;
  apb_write(REG_CTRL, 32'h1);
  start_frame(other);
  end_frame(other);
  start_frame(ctx);
  apb_write(REG_CTRL, CTRL_ABORT_BIT | 32'h1);
  tick();
  if (!ctx_flags[ctx].aborted) fail("frame being framed not flagged aborted");
  if (ctx_flags[other].aborted) fail("finished frame flagged aborted");
  expect_read(REG_CTRL, 32'h0, "CTRL after abort");

  // Abort with nothing being framed
  end_frame(ctx);
  release_all();
  start_frame(ctx);
  end_frame(ctx);
  apb_write(REG_CTRL, CTRL_ABORT_BIT);
  tick();
  if (ctx_flags[ctx].aborted) fail("abort after the frame end flagged the frame");

  // Abort in the cycle of the framer's frame start, with the ABORT written in
  // T + 2
  release_all();
  see_start();
  fork
    apb_write(REG_CTRL, CTRL_ABORT_BIT);
    begin
      tick(2);
      start_frame(ctx);
    end
  join
  tick();
  if (!ctx_flags[ctx].aborted) fail("frame starting with the abort pulse not flagged");
  release_all();

  // ABORT written in T + 1 lets the frame start and flags it
  fork
    apb_write(REG_CTRL, CTRL_ABORT_BIT);
    start_frame(ctx);
  join
  tick();
  if (ctx < 0) fail("frame with an ABORT in T + 1 did not start");
  else if (!ctx_flags[ctx].aborted) fail("frame with an ABORT in T + 1 not flagged");
  release_all();

  // A new frame in an aborted context starts clean
  start_frame(ctx);
  if (ctx_flags[ctx].aborted) fail("aborted flag not cleared when the context was taken");
  release_all();
endtask

// Per-context flags and dropped counts
task automatic test_flags();
  int ctx[NUM_CTX];
  for (int f = 0; f < NUM_CTX; f++) start_frame(ctx[f]);
  ct_axi_err = 1'b1;
  ct_axi_err_ctx = 2'd0;
  map_axi_err = 1'b1;
  map_axi_err_ctx = 2'd2;
  list_overflow = 1'b1;
  list_overflow_ctx = 2'd1;
  sym_dropped = 1'b1;
  sym_dropped_ctx = 2'd1;
  tick();
  ct_axi_err = 1'b0;
  map_axi_err = 1'b0;
  list_overflow = 1'b0;
  sym_dropped_ctx = 2'd2;
  tick(7);
  sym_dropped = 1'b0;
  tick();
  if (!ctx_flags[0].axi_error || ctx_flags[1].axi_error || !ctx_flags[2].axi_error) begin
    fail("axi_error flags");
  end

  // A list write error flags its own context only, and the master port's
  // error burst alone counts it
  if (CFAR_EN) begin
    logic [31:0] axi_errors;
    apb_read(REG_AXI_ERRORS, axi_errors);
    list_axi_err = 1'b1;
    list_axi_err_ctx = 2'd1;
    tick();
    list_axi_err = 1'b0;
    tick();
    if (!ctx_flags[1].axi_error) fail("list write error did not flag its context");
    expect_read(REG_AXI_ERRORS, axi_errors, "AXI_ERRORS counted a list error without a burst");
  end
  if (ctx_flags[0].overflow || !ctx_flags[1].overflow) fail("overflow flags");
  if (ctx_dropped[0] != 0 || ctx_dropped[1] != 1 || ctx_dropped[2] != 7) fail("dropped counts");
  release_all();
  start_frame(ctx[0]);
  if (ctx_flags[0].axi_error || ctx_dropped[0] != 0) fail("flags not cleared on take");
  release_all();
endtask

// Latency from frame end to the final list header (map header without the
// detector), with the two headers in either order
task automatic test_latency();
  int ctx;
  int waits[] = '{300, 40, 1000, 1, 77, 2};
  int gaps[] = '{3, 0, 500, 1, 2000, 0};
  int longest = 0;
  foreach (waits[i]) begin
    longint unsigned end_cycle;
    int expected;
    start_frame(ctx);
    tick(5);
    end_cycle = cycle;
    end_frame(ctx);
    tick(waits[i]);
    finish_headers(ctx, gaps[i], i % 2 == 1);
    expected = int'(latency_end_cycle - end_cycle);
    if (expected > longest) longest = expected;
    tick(2);
    expect_read(REG_LATENCY_LAST, 32'(expected), "LATENCY_LAST");
    expect_read(REG_LATENCY_MAX, 32'(longest), "LATENCY_MAX");
  end
endtask

// Write-one-to-clear against a new event, and o_irq
task automatic pulse_irq_source(int bit_index, bit on);
  case (bit_index)
    IRQ_MAP_DONE: ;
    IRQ_SYM_DROPPED: sym_skipped = on;
    IRQ_AXI_ERROR: axi_error_burst = on;
    IRQ_LIST_OVERFLOW: ;
    IRQ_REF_ERROR: ref_error = on;
    default: ;
  endcase
endtask

task automatic test_irq();
  int sources[] = '{IRQ_SYM_DROPPED, IRQ_AXI_ERROR, IRQ_REF_ERROR};
  apb_write(REG_IRQ_ENABLE, 32'h3F);
  foreach (sources[i]) begin
    int b = sources[i];
    pulse_irq_source(b, 1);
    tick();
    pulse_irq_source(b, 0);
    tick(2);
    expect_read(REG_IRQ_STATUS, 32'h1 << b, "event sets its bit");
    if (!irq) fail("o_irq low with an enabled bit set");

    // Clear while the same event fires again
    fork
      apb_write(REG_IRQ_STATUS, 32'h1 << b);
      begin
        tick();
        pulse_irq_source(b, 1);
        tick();
        pulse_irq_source(b, 0);
      end
    join
    expect_read(REG_IRQ_STATUS, 32'h1 << b, "event in the clear cycle lost");

    // Clear alone
    apb_write(REG_IRQ_STATUS, 32'h1 << b);
    expect_read(REG_IRQ_STATUS, 32'h0, "bit not cleared");
    tick(2);
    if (irq) fail("o_irq high with nothing pending");
  end

  // Masked bits raise no interrupt
  apb_write(REG_IRQ_ENABLE, 32'h0);
  ref_error = 1'b1;
  tick();
  ref_error = 1'b0;
  tick(3);
  if (irq) fail("o_irq high for a masked bit");
  apb_write(REG_IRQ_ENABLE, 32'h1 << IRQ_REF_ERROR);
  tick(2);
  if (!irq) fail("o_irq low after enabling a pending bit");
  apb_write(REG_IRQ_STATUS, 32'h3F);
endtask

// Event counters with simultaneous increments. With every context live each
// start at the port is skipped and counts in the cycle after it.
task automatic test_counters();
  int expected[6];
  int ctx;
  int lag = PORT_LEAD;
  logic [APB_ADDR_W-1:0] addr[6] = '{
      REG_SYM_FRAMED,
      REG_SYM_DONE,
      REG_SYM_DROPPED,
      REG_FRAMES_SKIPPED,
      REG_REF_ERRORS,
      REG_AXI_ERRORS
  };
  for (int f = 0; f < NUM_CTX; f++) start_frame(ctx);
  for (int k = 0; k < 6; k++) expected[k] = int'(m_event[k]);
  for (int n = 0; n < 3000; n++) begin
    sym_framed = $urandom_range(1) == 1;
    sym_skipped = $urandom_range(2) == 0;
    sym_done = $urandom_range(1) == 1;
    ref_error = $urandom_range(3) == 0;
    axi_error_burst = $urandom_range(3) == 0;
    if (n == 1) {sym_framed, sym_skipped, sym_done, ref_error, axi_error_burst} = '1;
    port_start  = !m_port_pending && !m_start_open && ($urandom_range(2) == 0 || n == 0);
    frame_start = m_start_open && cycle >= m_start_cycle + longint'(lag);
    if (port_start) lag = $urandom_range(PORT_LEAD + 3, PORT_LEAD);
    expected[0] += int'(sym_framed) + int'(sym_skipped);
    expected[1] += int'(sym_done);
    expected[2] += int'(sym_skipped);
    expected[3] += int'(port_start);
    expected[4] += int'(ref_error);
    expected[5] += int'(axi_error_burst);
    tick();
  end
  {sym_framed, sym_skipped, sym_done, ref_error, axi_error_burst, port_start, frame_start} = '0;
  if (m_port_pending || m_start_open) framer_start(ctx, lag);
  tick();
  for (int k = 0; k < 6; k++) expect_read(addr[k], 32'(expected[k]), "event counter");
  release_all();
endtask

// 64-bit cycle counters: capture of the high half, carry and clear
task automatic test_cycle_counters();
  logic [31:0] low;
  logic [31:0] high;
  apb_write(REG_CTRL, CTRL_CLEAR_BIT);
  apb_read(REG_CYCLES_LO, low);
  if (low > 4) fail($sformatf("CYCLES_LO %0d right after a clear", low));

  // Low half read just before the carry, high half after it. The counters are
  // preset close to the carry, which the counting assertion cannot follow.
  $assertoff(0, dut.u_count.a_total_counts);
  @(posedge clk);
  #1;
  dut.u_count.cycles_lo_r[0] = 32'hFFFF_FFF0;
  dut.u_count.cycles_hi_r[0] = 32'h0000_0005;
  m_cycles[0] = 64'h5_FFFF_FFF0;
  apb_read(REG_CYCLES_LO, low);
  tick(20);
  apb_read(REG_CYCLES_HI, high);
  if (high !== 32'h5) fail($sformatf("CYCLES_HI %h did not keep the captured half", high));
  apb_read(REG_CYCLES_LO, low);
  apb_read(REG_CYCLES_HI, high);
  if (high !== 32'h6 || low > 32'd40) fail($sformatf("carry into CYCLES_HI: %h_%h", high, low));

  // Gate counters wrap the same way
  @(posedge clk);
  #1;
  dut.u_count.cycles_lo_r[2] = 32'hFFFF_FFFE;
  m_cycles[2] = 64'h0_FFFF_FFFE;
  doppler_req = 1'b1;
  tick(6);
  doppler_req = 1'b0;
  apb_read(REG_DOPPLER_EN_LO, low);
  apb_read(REG_DOPPLER_EN_HI, high);
  if (high !== 32'h1) fail("carry into DOPPLER_EN_HI");
  apb_write(REG_CTRL, CTRL_CLEAR_BIT);
  expect_read(REG_DOPPLER_EN_HI, 32'h0, "DOPPLER_EN_HI after clear");
  $asserton(0, dut.u_count.a_total_counts);
endtask

// Clock-gate enables and the enabled-cycle counters
task automatic test_gates();
  int counts[3] = '{0, 0, 0};
  logic [31:0] value;
  logic [APB_ADDR_W-1:0] lo_addr[3] = '{REG_XFORM_EN_LO, REG_DOPPLER_EN_LO, REG_CFAR_EN_LO};
  apb_write(REG_CTRL, CTRL_CLEAR_BIT);
  for (int n = 0; n < 2000; n++) begin
    xform_req = $urandom_range(3) != 0;
    doppler_req = $urandom_range(1) == 0;
    cfar_req = CFAR_EN && $urandom_range(4) == 0;
    counts[0] += int'(xform_req);
    counts[1] += int'(doppler_req);
    counts[2] += int'(cfar_req);
    tick();
  end
  {xform_req, doppler_req, cfar_req} = '0;
  tick(3);
  for (int g = 0; g < 3; g++) begin
    apb_read(lo_addr[g], value);
    if (value !== 32'(counts[g])) begin
      fail($sformatf("gate %0d enabled cycles %0d expected %0d", g, value, counts[g]));
    end
  end

  // Debug overrides hold the gates open
  apb_write(REG_CG_CTRL, 32'h7);
  tick(2);
  if (!xform_en || !doppler_en || !cfar_en) fail("forced gate closed");
  apb_write(REG_CG_CTRL, 32'h2);
  tick(2);
  if (xform_en || !doppler_en || cfar_en) fail("gate overrides");
  apb_write(REG_CG_CTRL, 32'h0);
endtask

// STATUS.IDLE needs the framer stopped, no live context, no busy unit and no burst
task automatic test_idle();
  int ctx;
  expect_read(REG_STATUS, 32'h1, "idle");
  busy = 1'b1;
  expect_read(REG_STATUS, 32'h0, "busy unit");
  busy = 1'b0;
  axi_outstanding = 1'b1;
  expect_read(REG_STATUS, 32'h0, "burst outstanding");
  axi_outstanding = 1'b0;
  framer_running  = 1'b1;
  expect_read(REG_STATUS, 32'h2, "framer running");
  framer_running = 1'b0;
  start_frame(ctx);
  expect_read(REG_STATUS, 32'h10, "live context");
  release_all();
  expect_read(REG_STATUS, 32'h1, "idle again");
endtask

// PREADY low in reset, reset in mid-traffic, an access in the first cycle after it
task automatic test_reset();
  int ctx;
  logic [31:0] data;
  bit err;

  // Configure, make contexts live and leave a table access waiting
  apb_write(REG_FRAME_CFG, frame_cfg_word(1, 1, 1, 1, 0, 0));
  apb_write(REG_CTRL, CTRL_COMMIT_BIT | 32'h1);
  apb_write(REG_MARKER_OFFSET, 32'h55);
  start_frame(ctx);
  start_frame(ctx);
  apb_write(REG_IRQ_ENABLE, 32'h3F);
  ref_error = 1'b1;
  tick();
  ref_error = 1'b0;
  tbl_ready_percent = 0;
  fork
    apb_access(0, REG_WIN_DATA, '0, '0, data, err);
    begin
      tick(6);
      if (!win_valid) fail("table request not issued");
      do_reset(5);
    end
  join_any
  disable fork;
  tbl_ready_percent = 40;

  // An APB access phase held through reset gets no PREADY
  rst_n = 1'b0;
  psel = 1'b1;
  penable = 1'b1;
  pwrite = 1'b0;
  paddr = REG_ID;
  tick();
  for (int n = 0; n < 6; n++) begin
    #1;
    if (pready) fail("PREADY high in reset");
    tick();
  end
  psel = 1'b0;
  penable = 1'b0;

  // Setup phase in the first cycle after reset
  rst_n = 1'b1;
  apb_read(REG_ID, data);
  if (data !== 32'h4C48_0110) fail("ID read in the first cycle after reset");
  if (win_valid || coef_valid) fail("table request survived reset");
  if (irq || enable) fail("outputs not reset");
  test_reset_values();
endtask

// One APB transfer that meets a reset, the master not reset with the block.
// The setup phase falls in the last of the reset cycles, or the reset comes
// after the given number of access cycles (more than none only for a table
// access, which waits). The transfer is held until
// PREADY and returns the number of cycles from the first one after reset.
task automatic apb_across_reset(input bit write, input logic [APB_ADDR_W-1:0] addr,
                                input logic [31:0] data, input bit setup_in_reset,
                                input int access_cycles, input int reset_cycles,
                                output logic [31:0] rdata, output bit err, output int waits);
  psel = 1'b0;
  penable = 1'b0;
  pwrite = write;
  paddr = addr;
  pwdata = write ? data : $urandom;
  pstrb = write ? STRB_ALL : 4'b0000;
  if (setup_in_reset) begin
    rst_n = 1'b0;
    tick(reset_cycles - 1);
    psel = 1'b1;
    tick();
  end else begin
    psel = 1'b1;
    tick();
    penable = 1'b1;
    tick(access_cycles);
    rst_n = 1'b0;
    tick(reset_cycles);
  end
  rst_n = 1'b1;
  penable = 1'b1;
  waits = 0;
  #1;
  while (!pready && waits < 200) begin
    tick();
    #1;
    waits++;
  end
  rdata = prdata;
  err   = pslverr;
  if (!pready) fail($sformatf("APB access to %h not completed after reset", addr));
  tick();
  psel = 1'b0;
  penable = 1'b0;
  pwrite = 1'b0;
endtask

// A transfer that meets a reset completes as a new one a cycle after the
// reset, with the address, data and direction the master holds
task automatic test_apb_reset();
  logic [31:0] data;
  bit err;
  int waits;
  string what;

  // ID read, setup phase in reset
  for (int cycles = 1; cycles <= 4; cycles += 3) begin
    apb_across_reset(0, REG_ID, '0, 1, 0, cycles, data, err, waits);
    what = $sformatf("ID read set up in the last of %0d reset cycles", cycles);
    if (waits != 1 || err || data !== 32'h4C48_0110) begin
      fail($sformatf("%s: PREADY %0d cycles after reset, PSLVERR %b, data %h", what, waits + 1, err,
                     data));
    end
  end

  // ID read, reset from the first access cycle for 1 to 6 cycles
  for (int cycles = 1; cycles <= 6; cycles++) begin
    apb_across_reset(0, REG_ID, '0, 0, 0, cycles, data, err, waits);
    what = $sformatf("ID read with %0d reset cycles in its access phase", cycles);
    if (waits != 1 || err || data !== 32'h4C48_0110) begin
      fail($sformatf("%s: PREADY %0d cycles after reset, PSLVERR %b, data %h", what, waits + 1, err,
                     data));
    end
  end

  // A write cut by reset takes effect after it, and a refusal still refuses
  apb_across_reset(1, REG_IRQ_ENABLE, 32'h2A, 0, 0, 3, data, err, waits);
  if (waits != 1 || err) fail("IRQ_ENABLE write across reset");
  expect_read(REG_IRQ_ENABLE, 32'h2A, "IRQ_ENABLE written across reset");
  apb_across_reset(1, REG_RANGE_START, 32'd300, 1, 0, 2, data, err, waits);
  if (waits != 1 || err) fail("RANGE_START write set up in reset");
  expect_read(REG_RANGE_START, 32'd300, "RANGE_START written across reset");
  apb_across_reset(1, REG_RANGE_START, 32'd900, 0, 0, 1, data, err, waits);
  if (waits != 1 || !err) fail("refused write across reset");
  expect_read(REG_RANGE_START, 32'd0, "RANGE_START after a refused write across reset");

  // Table data ports: a request held by the table when the reset comes is
  // made again after it, and the access still waits for the table
  tbl_ready_percent = 0;
  apb_write(REG_COEF_ADDR, 32'h0001_0010);
  fork
    apb_across_reset(1, REG_COEF_DATA, 32'h0000_BEEF, 0, 5, 2, data, err, waits);
    begin
      tick(4);
      if (!coef_valid) fail("table request not issued before the reset");
      @(posedge rst_n);
      tick(4);
      if (!coef_valid || coef_req.index !== '0 || coef_req.bank) begin
        fail("table request not made again after the reset");
      end
      tbl_ready_percent = 40;
    end
  join
  if (err || waits < 4) fail($sformatf("table write across reset: PSLVERR %b, %0d waits", err,
                                       waits));
  apb_write(REG_COEF_ADDR, 32'h0);
  expect_read(REG_COEF_DATA, 32'h0000_BEEF, "table word written across reset");
  apb_across_reset(0, REG_WIN_DATA, '0, 1, 0, 3, data, err, waits);
  if (err) fail("table read set up in reset refused");
  expect_read(REG_WIN_ADDR, 32'h1, "WIN_ADDR after a table read across reset");
endtask

// Random registers and events against the model
task automatic random_apb(int transfers);
  logic [31:0] data;
  bit err;
  for (int n = 0; n < transfers; n++) begin
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0] w;
    bit write;
    int pick;
    pick = $urandom_range(99);
    write = $urandom_range(2) != 0;
    w = $urandom;
    if (pick < 10) begin
      addr = REG_CTRL;
      w = w & 32'h3;
      if ($urandom_range(9) == 0) w = w | CTRL_ABORT_BIT;
      if ($urandom_range(19) == 0) w = w | CTRL_CLEAR_BIT;
    end else if (pick < 20) begin
      addr = REG_FRAME_CFG;
      if ($urandom_range(9) != 0) w[1:0] = 2'($urandom_range(2));
    end else if (pick < 28) begin
      addr = $urandom_range(1) ? REG_COEF_DATA : REG_WIN_DATA;
    end else if (pick < 34) begin
      addr = $urandom_range(1) ? REG_COEF_ADDR : REG_WIN_ADDR;
    end else if (pick < 40) begin
      addr = REG_IRQ_STATUS;
    end else if (pick < 44) begin
      addr = 12'($urandom_range('h210) & ~32'h3);
    end else if (pick < 47) begin
      addr = 12'($urandom);
    end else begin
      logic [APB_ADDR_W-1:0] regs[] = '{
          REG_STATUS,
          REG_IRQ_ENABLE,
          REG_RANGE_START,
          REG_MARKER_OFFSET,
          REG_CP_COUNT,
          REG_CG_CTRL,
          REG_CT_BASE_LO,
          REG_MAP_BASE_HI,
          REG_CFAR_CFG,
          REG_CFAR_RANGE,
          REG_DET_CAP,
          REG_SYM_FRAMED,
          REG_SYM_DROPPED,
          REG_FRAME_SEQ,
          REG_LATENCY_LAST,
          REG_LATENCY_MAX,
          REG_CYCLES_LO,
          REG_CYCLES_HI,
          REG_XFORM_EN_LO,
          REG_CFAR_EN_HI,
          REG_SCALE_BASE + 12'h8,
          REG_CP_TABLE_BASE + 12'h10
      };
      addr = regs[$urandom_range(regs.size()-1)];
      if (addr == REG_RANGE_START) w = 32'($urandom_range(800));
      if (addr == REG_CP_COUNT) w = 32'($urandom_range(70));
      if (addr == REG_DET_CAP) w = 32'($urandom_range(1100));
      if (addr == REG_CFAR_CFG && $urandom_range(1) == 0) w = random_cfar_cfg();
    end
    apb_access(write, addr, w, ($urandom_range(15) == 0) ? 4'($urandom) : STRB_ALL, data, err);
    if ($urandom_range(3) == 0) tick($urandom_range(4));
  end
endtask

task automatic end_after(int ctx, int wait_cycles, ref longint unsigned end_cycle[NUM_CTX]);
  tick(wait_cycles);
  end_cycle[ctx] = cycle;
  end_frame(ctx);
endtask

task automatic check_latency(int expected, ref int longest, input string what);
  if (expected > longest) longest = expected;
  tick(2);
  expect_read(REG_LATENCY_LAST, 32'(expected), {"LATENCY_LAST after ", what});
  expect_read(REG_LATENCY_MAX, 32'(longest), {"LATENCY_MAX after ", what});
endtask

// The latency ends at the header that the build names, not at the release:
// a list header ahead of its map header, a map header of one context in the
// cycle of another's list header, and a context that stays live after its
// count has ended.
task automatic test_latency_end();
  int ctx[NUM_CTX];
  longint unsigned end_cycle[NUM_CTX];
  int longest;
  logic [31:0] value;
  apb_read(REG_LATENCY_MAX, value);
  longest = int'(value);
  for (int i = 0; i < NUM_CTX; i++) begin
    start_frame(ctx[i]);
    end_after(ctx[i], 5 + 20 * i, end_cycle);
  end

  // Context 1, list header first where there is one
  tick(30);
  if (CFAR_EN) begin
    header_done(1, ctx[1]);
    check_latency(int'(latency_end_cycle - end_cycle[ctx[1]]), longest, "an early list header");
    if (MAP_EXPORT_EN && !m_live[ctx[1]]) fail("context released before its map header");
    tick(40);
    if (MAP_EXPORT_EN) header_done(0, ctx[1]);
    tick(2);
    expect_read(REG_LATENCY_LAST, 32'(latency_end_cycle - end_cycle[ctx[1]]),
                "LATENCY_LAST moved with the map header");
  end else begin
    header_done(0, ctx[1]);
    check_latency(int'(latency_end_cycle - end_cycle[ctx[1]]), longest, "a map header");
  end

  // Map header of context 0 with the list header of context 2
  tick(15);
  if (MAP_EXPORT_EN && CFAR_EN) begin
    latency_end_cycle = cycle;
    map_hdr_done = 1'b1;
    map_hdr_done_ctx = CTX_W'(ctx[0]);
    list_hdr_done = 1'b1;
    list_hdr_done_ctx = CTX_W'(ctx[2]);
    tick();
    map_hdr_done  = 1'b0;
    list_hdr_done = 1'b0;
    check_latency(int'(latency_end_cycle - end_cycle[ctx[2]]), longest,
                  "a list header beside another context's map header");
    tick(60);
    header_done(1, ctx[0]);
    check_latency(int'(latency_end_cycle - end_cycle[ctx[0]]), longest, "the last list header");
    header_done(0, ctx[2]);
    tick(2);
    expect_read(REG_LATENCY_LAST, 32'(latency_end_cycle - end_cycle[ctx[0]]),
                "LATENCY_LAST moved with a map header");
  end else begin
    finish_headers(ctx[2]);
    check_latency(int'(latency_end_cycle - end_cycle[ctx[2]]), longest, "context 2");
    tick(60);
    finish_headers(ctx[0]);
    check_latency(int'(latency_end_cycle - end_cycle[ctx[0]]), longest, "context 0");
  end
  release_all();
endtask

bit events_on = 0;

function automatic bit in_frame(int c);
  return (m_framing && m_framing_ctx == c) || (m_start_open && m_held_free && m_held_ctx == c);
endfunction

// Skew of the first sample of a frame behind its start at the port, mostly
// short and now and then as long as a full skew FIFO makes it
function automatic int random_lag();
  return ($urandom_range(7) == 0) ? $urandom_range(40, PORT_LEAD) :
      $urandom_range(PORT_LEAD + 4, PORT_LEAD);
endfunction

// Legal framer and datapath events, chosen from the model state of each cycle.
// As the ingest does, the framer sees a start at the port only while it runs
// with the enable and no abort, stays in its run until the frame start, and
// pulses that two or more cycles later. A start often comes in the access
// cycle of an ABORT, which cancels it.
task automatic random_events();
  int lag = PORT_LEAD;
  bit enable_seen = 1'b0;
  while (events_on) begin
    int live_list[$];
    bit can_start;
    for (int c = 0; c < NUM_CTX; c++) if (m_live[c]) live_list.push_back(c);
    can_start   = rst_n && framer_running && enable && !abort && !m_port_pending && !m_start_open;
    port_start  = can_start && ($urandom_range(20) == 0 || m_abort_ahead);
    frame_start = m_start_open && cycle >= m_start_cycle + longint'(lag);
    if (port_start) lag = random_lag();
    frame_end = m_framing && !m_start_open && $urandom_range(40) == 0;
    frame_end_ctx = CTX_W'(m_framing_ctx);
    // The framer leaves idle only while enabled, and without the enable it
    // runs on only for a frame in flight. It stops a cycle after it sees the
    // enable low.
    if (!framer_running) begin
      if (enable && $urandom_range(40) == 0) framer_running = 1'b1;
    end else if (!port_start && !m_port_pending && !m_start_open) begin
      if ((!enable_seen && !m_framing) || $urandom_range(200) == 0) framer_running = 1'b0;
    end
    enable_seen = enable;
    sym_framed = $urandom_range(3) == 0;
    sym_skipped = $urandom_range(20) == 0;
    sym_done = $urandom_range(3) == 0;
    ref_error = $urandom_range(50) == 0;
    axi_error_burst = $urandom_range(50) == 0;
    busy = $urandom_range(3) == 0;
    axi_outstanding = $urandom_range(3) == 0;
    xform_req = $urandom_range(1) == 0;
    doppler_req = $urandom_range(2) == 0;
    cfar_req = CFAR_EN && $urandom_range(3) == 0;
    sym_dropped = 1'b0;
    ct_axi_err = 1'b0;
    map_axi_err = 1'b0;
    list_axi_err = 1'b0;
    list_overflow = 1'b0;
    map_hdr_done = 1'b0;
    list_hdr_done = 1'b0;
    if (live_list.size() > 0) begin
      int c = live_list[$urandom_range(live_list.size()-1)];
      sym_dropped = $urandom_range(10) == 0;
      sym_dropped_ctx = CTX_W'(c);
      c = live_list[$urandom_range(live_list.size()-1)];
      ct_axi_err = $urandom_range(60) == 0;
      ct_axi_err_ctx = CTX_W'(c);
      c = live_list[$urandom_range(live_list.size()-1)];
      map_axi_err = $urandom_range(60) == 0;
      map_axi_err_ctx = CTX_W'(c);
      c = live_list[$urandom_range(live_list.size()-1)];
      list_axi_err = CFAR_EN && $urandom_range(60) == 0;
      list_axi_err_ctx = CTX_W'(c);
      c = live_list[$urandom_range(live_list.size()-1)];
      list_overflow = $urandom_range(60) == 0;
      list_overflow_ctx = CTX_W'(c);
      // Headers are written only after the frame has started and ended
      c = live_list[$urandom_range(live_list.size()-1)];
      map_hdr_done = m_map_wait[c] && !in_frame(c) && $urandom_range(50) == 0;
      map_hdr_done_ctx = CTX_W'(c);
      c = live_list[$urandom_range(live_list.size()-1)];
      list_hdr_done = m_list_wait[c] && !in_frame(c) && $urandom_range(50) == 0;
      list_hdr_done_ctx = CTX_W'(c);
    end
    tick();
  end
  port_start = 1'b0;
  {frame_start, frame_end, sym_framed, sym_skipped, sym_done, ref_error} = '0;
  {axi_error_burst, busy, axi_outstanding, xform_req, doppler_req, cfar_req} = '0;
  {sym_dropped, ct_axi_err, map_axi_err, list_axi_err, list_overflow, map_hdr_done} = '0;
  list_hdr_done = 1'b0;
  framer_running = 1'b0;
endtask

task automatic test_random();
  test_latency_end();
  for (int round = 0; round < 6; round++) begin
    events_on = 1;
    fork
      random_events();
      begin
        random_apb(400);

        // Every other round ends with a reset while the events keep coming
        if (round % 2 == 1) begin
          do_reset($urandom_range(6, 1));
          random_apb(20);
        end
        events_on = 0;
      end
    join
    tick(3);
  end
  $display("tb_ctrl: random run took %0d contexts, skipped %0d frames, cancelled %0d starts",
           take_count, skip_count, cancel_count);
  if (take_count < 20 || released_count < 10) begin
    fail($sformatf("random run took %0d and released %0d contexts", take_count, released_count));
  end
endtask

// ENABLE set again while the frame of the previous run may still hold symbols
int abort_pulses = 0;

always @(posedge clk) if (rst_n && abort) abort_pulses++;

// The framer stops in the cycle after an abort, as the real one does
task automatic stop_framer_on_abort();
  @(posedge clk iff abort);
  #1;
  framer_running = 1'b0;
endtask

// Framer goes idle now. Expect our own abort in the next cycle and the enable
// in the cycle after it, with the frame not flagged aborted.
task automatic expect_flush(int ctx, string what);
  int pulses;
  pulses = abort_pulses;
  if (enable || abort) fail($sformatf("%s: enable %b abort %b before the abort", what, enable, abort));
  tick();
  if (!abort || enable) fail($sformatf("%s: enable %b abort %b, abort expected", what, enable, abort));
  tick();
  if (abort || !enable) fail($sformatf("%s: enable %b abort %b a cycle after the abort", what,
                                       enable, abort));
  if (abort_pulses != pulses + 1) fail($sformatf("%s: %0d aborts", what, abort_pulses - pulses));
  if (ctx >= 0 && ctx_flags[ctx].aborted) fail($sformatf("%s: frame flagged aborted", what));
  if (ctx >= 0 && !ctx_flags[ctx].valid) fail($sformatf("%s: context released", what));
endtask

// Write ENABLE with the framer idle, with or without our abort first
task automatic write_enable(bit flush, int ctx, string what);
  int pulses;
  pulses = abort_pulses;
  apb_write(REG_CTRL, 32'h1);
  if (flush) begin
    expect_flush(ctx, what);
  end else begin
    if (!enable) fail($sformatf("%s: ENABLE held back", what));
    if (abort_pulses != pulses) fail($sformatf("%s: abort sent", what));
  end
  expect_read(REG_CTRL, 32'h1, what);
endtask

task automatic test_reenable();
  int ctx;
  int pulses;

  write_enable(0, -1, "ENABLE of a fresh block");

  // ENABLE cleared and set again during the last frame: held until the frame
  // ends, then our abort, then the enable
  framer_running = 1'b1;
  start_frame(ctx);
  tick(5);
  apb_write(REG_CTRL, 32'h0);
  if (enable) fail("enable still high after ENABLE was cleared");
  pulses = abort_pulses;
  apb_write(REG_CTRL, 32'h1);
  expect_read(REG_CTRL, 32'h1, "CTRL while the enable waits for the frame end");
  expect_read(REG_STATUS, 32'h2 | (32'h10 << ctx), "STATUS while the enable waits");
  tick(20);
  if (enable || abort_pulses != pulses) fail("enable or abort during the last frame");
  end_frame(ctx);
  tick(3);
  framer_running = 1'b0;
  expect_flush(ctx, "ENABLE set during the last frame");
  release_all();

  // ENABLE set with the framer already idle and the frame's context live
  framer_running = 1'b1;
  start_frame(ctx);
  apb_write(REG_CTRL, 32'h0);
  end_frame(ctx);
  framer_running = 1'b0;
  tick(10);
  write_enable(1, ctx, "ENABLE after the frame end");
  release_all();

  // ABORT while the enable waits: one abort, the running frame flagged, the
  // enable cancelled, and no abort of our own once the framer stops
  framer_running = 1'b1;
  start_frame(ctx);
  apb_write(REG_CTRL, 32'h0);
  apb_write(REG_CTRL, 32'h1);
  if (enable) fail("enable during the last frame");
  pulses = abort_pulses;
  fork
    stop_framer_on_abort();
    apb_write(REG_CTRL, CTRL_ABORT_BIT | 32'h1);
  join
  tick(20);
  if (abort_pulses != pulses + 1) fail($sformatf("%0d aborts for one ABORT", abort_pulses - pulses));
  if (!ctx_flags[ctx].aborted) fail("frame running at the ABORT not flagged");
  if (enable) fail("enable after ABORT cancelled it");
  expect_read(REG_CTRL, 32'h0, "CTRL after ABORT of a waiting enable");

  // The ABORT dropped everything, so the next ENABLE acts at once
  write_enable(0, ctx, "ENABLE after an ABORT");
  release_all();

  // A second write clears ENABLE before it took effect: no abort, no enable
  framer_running = 1'b1;
  start_frame(ctx);
  apb_write(REG_CTRL, 32'h0);
  apb_write(REG_CTRL, 32'h1);
  apb_write(REG_CTRL, 32'h0);
  pulses = abort_pulses;
  end_frame(ctx);
  framer_running = 1'b0;
  tick(20);
  if (enable || abort_pulses != pulses) fail("cancelled ENABLE still acted");
  expect_read(REG_CTRL, 32'h0, "CTRL after the cancelling write");

  // Set once more with the frame still live: our abort, then the enable
  write_enable(1, ctx, "ENABLE after a cancelled one");

  // A run whose frames are all released leaves nothing behind
  framer_running = 1'b1;
  start_frame(ctx);
  apb_write(REG_CTRL, 32'h0);
  end_frame(ctx);
  framer_running = 1'b0;
  release_all();
  write_enable(0, -1, "ENABLE with the block idle");
  apb_write(REG_CTRL, 32'h0);

  // A busy unit or an outstanding burst keeps the block from idle
  framer_running = 1'b1;
  tick(3);
  framer_running = 1'b0;
  busy = 1'b1;
  tick(3);
  write_enable(1, -1, "ENABLE with a busy unit");
  busy = 1'b0;
  apb_write(REG_CTRL, 32'h0);
  framer_running = 1'b1;
  tick(3);
  framer_running = 1'b0;
  axi_outstanding = 1'b1;
  tick(3);
  write_enable(1, -1, "ENABLE with a burst outstanding");
  axi_outstanding = 1'b0;
endtask

// ENABLE and COMMIT written around the release of the last context of a run
// that has ended. The writes of one sweep differ only in the access cycle.
bit flush_watch = 0;
int flush_ctx;
longint flush_abort_at;
longint flush_enable_at;
longint flush_live_until;

always @(negedge clk) begin
  if (flush_watch && rst_n) begin
    if (abort && flush_abort_at < 0) flush_abort_at = longint'(cycle);
    if (enable && flush_enable_at < 0) flush_enable_at = longint'(cycle);
    if (ctx_flags[flush_ctx].valid) flush_live_until = longint'(cycle);
  end
end

function automatic string from_release(longint offset);
  if (offset < 0) return $sformatf("R - %0d", -offset);
  return $sformatf("R + %0d", offset);
endfunction

task automatic flush_release_at(int offset);
  int ctx;
  longint release_cycle;
  string what;

  what = $sformatf("ENABLE | COMMIT with its access cycle %0d from the release", offset);
  do_reset();
  apb_write(REG_CTRL, 32'h1);
  framer_running = 1'b1;
  start_frame(ctx);
  apb_write(REG_CTRL, 32'h0);
  tick(3);
  end_frame(ctx);
  framer_running = 1'b0;
  tick(4);

  // The last header acknowledgement lands in R
  release_cycle = longint'(cycle) + 4;
  flush_ctx = ctx;
  flush_abort_at = -1;
  flush_enable_at = -1;
  flush_live_until = -1;
  flush_watch = 1;
  fork
    begin
      while (longint'(cycle) < release_cycle - longint'(MAP_EXPORT_EN && CFAR_EN)) tick();
      finish_headers(ctx);
    end
    begin
      while (longint'(cycle) < release_cycle + offset - 1) tick();
      apb_write(REG_CTRL, 32'h1 | CTRL_COMMIT_BIT);
    end
  join
  tick(6);
  flush_watch = 0;
  $display("tb_ctrl: access cycle %s, abort %s, enable %s", from_release(offset),
           flush_abort_at < 0 ? "none" : from_release(flush_abort_at - release_cycle),
           flush_enable_at < 0 ? "none" : from_release(flush_enable_at - release_cycle));

  if (flush_live_until != release_cycle) fail($sformatf("%s: context not released in R", what));
  if (flush_enable_at < 0) fail($sformatf("%s: enable never rose", what));
  else if (flush_abort_at >= 0 && flush_enable_at != flush_abort_at + 1)
    fail($sformatf("%s: enable not in the cycle after the abort", what));
  expect_read(REG_CTRL, 32'h1 | CTRL_COMMIT_BIT, what);
endtask

task automatic test_flush_release();
  for (int offset = -2; offset <= 2; offset++) flush_release_at(offset);
endtask

task automatic run_test(string name);
  pprot = 3'($urandom);
  do_reset();
  case (name)
    "regs": begin
      test_reset_values();
      test_read_write();
      do_reset();
      test_refusals();
      do_reset();
      test_tables();
      do_reset();
      test_setup_decision();
    end
    "frames": begin
      test_commit();
      test_snapshots();
      test_contexts();
      test_abort();
      test_flags();
      test_latency();
      test_latency_end();
    end
    "events": begin
      test_irq();
      test_counters();
      test_cycle_counters();
      test_gates();
      test_idle();
    end
    "reenable": test_reenable();
    "flush_release": test_flush_release();
    "reset":  test_reset();
    "apb_reset": test_apb_reset();
    "commit_port": begin
      test_commit_port();
      test_commit_banks();
    end
    "random": test_random();
    "cancel_commit": test_cancel_commit();
    "ctx_decision": test_ctx_decision();
    "base_start": test_base_start();
    "start_visible": test_start_visible();
    default:  fail($sformatf("unknown test %s", name));
  endcase
endtask
