// Tracker control: APB registers, job queue, phase sequencer, counters
//
// Every APB access is judged in its setup phase and completes in the next
// cycle, with PREADY, PSLVERR and the read data from flops. Pushed jobs wait
// in a two-entry queue, and each job takes a copy of the configuration as it
// starts. The sequencer then starts fetch, predict, associate, update and the
// final header in turn, and keeps ID_NEXT, the last time stamp and the live
// count between jobs, while the datapath clock is requested from a flop.
module lh_trk_ctrl
  import lh_trk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,
    output logic                  o_irq,

    // Job to the datapath
    output logic        o_job_start,
    output lh_trk_job_t o_job,
    output lh_trk_cfg_t o_cfg,
    output logic        o_abort,

    // Phase pulses
    output logic o_predict_start,
    output logic o_assoc_start,
    output logic o_update_start,
    output logic o_finish,
    output logic o_clear,

    // State kept between jobs
    output logic [    TIME_W-1:0] o_last_ts,
    output logic                  o_last_ts_valid,
    output logic [ID_COUNT_W-1:0] o_id_next,

    // Events from the datapath
    input logic                  i_info_valid,
    input lh_trk_list_info_t     i_info,
    input logic                  i_fetch_done,
    input lh_trk_fetch_result_t  i_fetch_result,
    input logic                  i_predict_done,
    input logic                  i_assoc_done,
    input logic                  i_update_done,
    input lh_trk_update_result_t i_update_result,
    input logic                  i_clear_done,
    input logic                  i_job_done,
    input lh_trk_hdr_flags_t     i_done_flags,
    input logic                  i_done_header_error,
    input logic                  i_fetch_axi_error,
    input logic                  i_wr_axi_error,

    output logic o_cg_en
);

  // Register fields
  localparam int CTRL_PUSH = 0;
  localparam int CTRL_ABORT = 1;
  localparam int CTRL_TRACK_CLEAR = 2;
  localparam int CTRL_COUNT_CLEAR = 3;
  localparam int STATUS_IDLE = 0;
  localparam int STATUS_BUSY = 1;
  localparam int STATUS_CLEARING = 2;
  localparam int STATUS_QUEUED_LSB = 4;
  localparam int STATUS_LIVE_LSB = 8;
  localparam int IRQ_JOB_DONE = 0;
  localparam int IRQ_ERROR = 1;
  localparam int IRQ_CLEAR_DONE = 2;
  localparam int NUM_IRQ = 3;
  localparam int CONFIRM_M_LSB = 0;
  localparam int CONFIRM_N_LSB = 4;
  localparam int DELETE_MISSES_LSB = 8;
  localparam int FLAGS_W = 16;
  localparam int LO_TOP = 31;
  localparam int HI_W = ADDR_W - 32;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam logic [CONFIRM_W-1:0] CONFIRM_MAX = CONFIRM_W'(HIST_W);
  localparam logic [ID_COUNT_W-1:0] ID_NEXT_RESET = ID_COUNT_W'(1);

  // Counters
  localparam int NUM_COUNTERS = 6;
  localparam int CNT_JOBS = 0;
  localparam int CNT_BIRTHS = 1;
  localparam int CNT_DELETIONS = 2;
  localparam int CNT_REFUSED = 3;
  localparam int CNT_BUSY = 4;
  localparam int CNT_AXI_ERRORS = 5;
  localparam logic [APB_ADDR_W-1:0] COUNT_END = REG_JOBS_DONE + APB_ADDR_W'(NUM_COUNTERS * 4);

  localparam lh_trk_cfg_t CFG_RESET = '{
      tau_scale: TAU_SCALE_RESET,
      qv: QV_RESET,
      qr: QR_RESET,
      r_range: R_RANGE_RESET,
      r_vel: R_VEL_RESET,
      p0_range: P0_RANGE_RESET,
      p0_vel: P0_VEL_RESET,
      gate: GATE_RESET,
      p_limit: P_LIMIT_RESET,
      gap_limit: GAP_LIMIT_RESET,
      confirm_m: CONFIRM_M_RESET,
      confirm_n: CONFIRM_N_RESET,
      delete_misses: DELETE_MISSES_RESET
  };

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CTRL,
    SEL_STATUS,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_CG_CTRL,
    SEL_LAST_FLAGS,
    SEL_ID_NEXT,
    SEL_LIST_LO,
    SEL_LIST_HI,
    SEL_TRACK_LO,
    SEL_TRACK_HI,
    SEL_TAU_SCALE,
    SEL_QV,
    SEL_QR,
    SEL_R_RANGE,
    SEL_R_VEL,
    SEL_P0_RANGE,
    SEL_P0_VEL,
    SEL_GATE,
    SEL_P_LIMIT,
    SEL_GAP_LIMIT,
    SEL_TRACK_CFG,
    SEL_COUNTER
  } sel_e;

  typedef struct packed {
    sel_e sel;
    logic [2:0] index;
  } decode_t;

  // An aborted job passes through STOP on its way to FINISH
  typedef enum logic [2:0] {
    PH_IDLE,
    PH_FETCH,
    PH_PREDICT,
    PH_ASSOC,
    PH_UPDATE,
    PH_STOP,
    PH_FINISH,
    PH_CLEAR
  } phase_e;

  function automatic decode_t decode(logic [APB_ADDR_W-1:0] addr);
    decode_t d;
    d.sel   = SEL_NONE;
    d.index = '0;
    case (addr)
      REG_ID: d.sel = SEL_ID;
      REG_CTRL: d.sel = SEL_CTRL;
      REG_STATUS: d.sel = SEL_STATUS;
      REG_IRQ_STATUS: d.sel = SEL_IRQ_STATUS;
      REG_IRQ_ENABLE: d.sel = SEL_IRQ_ENABLE;
      REG_CG_CTRL: d.sel = SEL_CG_CTRL;
      REG_LAST_FLAGS: d.sel = SEL_LAST_FLAGS;
      REG_ID_NEXT: d.sel = SEL_ID_NEXT;
      REG_LIST_LO: d.sel = SEL_LIST_LO;
      REG_LIST_HI: d.sel = SEL_LIST_HI;
      REG_TRACK_LO: d.sel = SEL_TRACK_LO;
      REG_TRACK_HI: d.sel = SEL_TRACK_HI;
      REG_TAU_SCALE: d.sel = SEL_TAU_SCALE;
      REG_QV: d.sel = SEL_QV;
      REG_QR: d.sel = SEL_QR;
      REG_R_RANGE: d.sel = SEL_R_RANGE;
      REG_R_VEL: d.sel = SEL_R_VEL;
      REG_P0_RANGE: d.sel = SEL_P0_RANGE;
      REG_P0_VEL: d.sel = SEL_P0_VEL;
      REG_GATE: d.sel = SEL_GATE;
      REG_P_LIMIT: d.sel = SEL_P_LIMIT;
      REG_GAP_LIMIT: d.sel = SEL_GAP_LIMIT;
      REG_TRACK_CFG: d.sel = SEL_TRACK_CFG;
      default: begin
        if (addr[1:0] == 2'b00 && addr >= REG_JOBS_DONE && addr < COUNT_END) begin
          d.sel   = SEL_COUNTER;
          d.index = addr[4:2];
        end
      end
    endcase
    return d;
  endfunction

  // Register state
  sel_e sel_r;
  logic [APB_DATA_W-1:0] rdata_r;
  logic error_r;
  logic pready_r;

  logic [ADDR_W-1:ADDR_LO] list_r;
  logic [ADDR_W-1:ADDR_LO] track_r;
  lh_trk_cfg_t cfg_r;
  lh_trk_cfg_t cfg_nxt;
  logic cg_force_r;
  logic cg_force_nxt;
  logic [NUM_IRQ-1:0] irq_status_r;
  logic [NUM_IRQ-1:0] irq_enable_r;
  logic irq_r;
  logic [FLAGS_W:0] last_flags_r;
  logic [NUM_COUNTERS-1:0][31:0] counter_r;

  // State kept between jobs
  logic [ID_COUNT_W-1:0] id_next_r;
  logic [TIME_W-1:0] last_ts_r;
  logic last_ts_valid_r;
  logic [TRACK_COUNT_W-1:0] live_r;

  // Sequencer
  phase_e phase_r;
  phase_e phase_nxt;
  lh_trk_job_t job_r;
  lh_trk_cfg_t cfg_copy_r;
  logic job_start_r;
  logic predict_start_r;
  logic assoc_start_r;
  logic update_start_r;
  logic finish_r;
  logic clear_r;
  logic aborted_r;
  logic cg_en_r;
  logic running;
  logic clearing;

  // Queue
  logic queue_empty;
  logic queue_full;
  logic [QUEUE_COUNT_W-1:0] queued;
  lh_trk_job_t queue_head;
  logic idle;

  assign running = phase_r != PH_IDLE && phase_r != PH_CLEAR;
  assign clearing = phase_r == PH_CLEAR;
  assign idle = phase_r == PH_IDLE && queue_empty;

  // Setup phase. An access phase without PREADY, whose setup phase fell in
  // reset, is judged here as well, so it completes a cycle late instead of
  // hanging.
  logic setup;
  logic access;
  decode_t decode_now;
  logic read_only;
  logic value_bad;
  logic ctrl_refused;
  logic refused;
  logic error_setup;
  logic abort_setup;
  logic [CONFIRM_W-1:0] confirm_m_new;
  logic [CONFIRM_W-1:0] confirm_n_new;
  logic [MISS_W-1:0] delete_misses_new;

  assign setup = i_apb_psel && (!i_apb_penable || !pready_r);
  assign access = i_apb_psel && i_apb_penable && pready_r;
  assign decode_now = decode(i_apb_paddr);

  assign confirm_m_new = i_apb_pwdata[CONFIRM_M_LSB+:CONFIRM_W];
  assign confirm_n_new = i_apb_pwdata[CONFIRM_N_LSB+:CONFIRM_W];
  assign delete_misses_new = i_apb_pwdata[DELETE_MISSES_LSB+:MISS_W];

  assign read_only = decode_now.sel inside {SEL_ID, SEL_STATUS, SEL_LAST_FLAGS, SEL_COUNTER};

  always_comb begin
    case (decode_now.sel)
      SEL_R_RANGE, SEL_R_VEL: value_bad = i_apb_pwdata[VAR_W-1:0] < VAR_R_MIN;
      SEL_TRACK_CFG:
      value_bad = confirm_m_new == '0 || confirm_n_new < confirm_m_new
          || confirm_n_new > CONFIRM_MAX || delete_misses_new == '0;
      SEL_ID_NEXT: value_bad = i_apb_pwdata[ID_COUNT_W-1:0] == '0 || !idle;
      default: value_bad = 1'b0;
    endcase
  end

  // With ABORT set, PUSH and TRACK_CLEAR are ignored rather than refused
  assign ctrl_refused = !i_apb_pwdata[CTRL_ABORT]
      && ((i_apb_pwdata[CTRL_PUSH] && i_apb_pwdata[CTRL_TRACK_CLEAR])
          || (i_apb_pwdata[CTRL_PUSH] && queue_full)
          || (i_apb_pwdata[CTRL_TRACK_CLEAR] && !idle));
  assign refused = value_bad || (decode_now.sel == SEL_CTRL && ctrl_refused);
  assign error_setup = decode_now.sel == SEL_NONE
      || (i_apb_pwrite && (i_apb_pstrb != 4'hF || read_only || refused));

  // ABORT acts from its setup phase, so that the phase of the job in that
  // cycle decides whether the commit still starts, and a queued job cannot
  // slip out before the queue is emptied.
  assign abort_setup = setup && i_apb_pwrite && decode_now.sel == SEL_CTRL && i_apb_pstrb == 4'hF
      && i_apb_pwdata[CTRL_ABORT];

  // Access phase
  logic write;
  logic [APB_DATA_W-1:0] wdata;

  assign write = access && i_apb_pwrite && !error_r;
  assign wdata = i_apb_pwdata;

  // The reset masks PREADY, so that a reset cutting a setup phase short does
  // not complete it
  assign o_apb_pready = pready_r && i_rst_n;
  assign o_apb_pslverr = error_r && pready_r;
  assign o_apb_prdata = rdata_r;

  // Read data
  logic [APB_DATA_W-1:0] read_value;

  always_comb begin
    read_value = '0;
    case (decode_now.sel)
      SEL_ID: read_value = ID_VALUE;
      SEL_STATUS: begin
        read_value[STATUS_IDLE] = idle;
        read_value[STATUS_BUSY] = running;
        read_value[STATUS_CLEARING] = clearing;
        read_value[STATUS_QUEUED_LSB+:QUEUE_COUNT_W] = queued;
        read_value[STATUS_LIVE_LSB+:TRACK_COUNT_W] = live_r;
      end
      SEL_IRQ_STATUS: read_value[NUM_IRQ-1:0] = irq_status_r;
      SEL_IRQ_ENABLE: read_value[NUM_IRQ-1:0] = irq_enable_r;
      SEL_CG_CTRL: read_value[0] = cg_force_r;
      SEL_LAST_FLAGS: read_value[FLAGS_W:0] = last_flags_r;
      SEL_ID_NEXT: read_value[ID_COUNT_W-1:0] = id_next_r;
      SEL_LIST_LO: read_value[LO_TOP:ADDR_LO] = list_r[LO_TOP:ADDR_LO];
      SEL_LIST_HI: read_value[HI_W-1:0] = list_r[ADDR_W-1:32];
      SEL_TRACK_LO: read_value[LO_TOP:ADDR_LO] = track_r[LO_TOP:ADDR_LO];
      SEL_TRACK_HI: read_value[HI_W-1:0] = track_r[ADDR_W-1:32];
      SEL_TAU_SCALE: read_value[TAU_SCALE_W-1:0] = cfg_r.tau_scale;
      SEL_QV: read_value = cfg_r.qv;
      SEL_QR: read_value = cfg_r.qr;
      SEL_R_RANGE: read_value[VAR_W-1:0] = cfg_r.r_range;
      SEL_R_VEL: read_value[VAR_W-1:0] = cfg_r.r_vel;
      SEL_P0_RANGE: read_value[VAR_W-1:0] = cfg_r.p0_range;
      SEL_P0_VEL: read_value[VAR_W-1:0] = cfg_r.p0_vel;
      SEL_GATE: read_value[GATE_W-1:0] = cfg_r.gate;
      SEL_P_LIMIT: read_value[P_LIMIT_W-1:0] = cfg_r.p_limit;
      SEL_GAP_LIMIT: read_value[GAP_LIMIT_W-1:0] = cfg_r.gap_limit;
      SEL_TRACK_CFG: begin
        read_value[CONFIRM_M_LSB+:CONFIRM_W]  = cfg_r.confirm_m;
        read_value[CONFIRM_N_LSB+:CONFIRM_W]  = cfg_r.confirm_n;
        read_value[DELETE_MISSES_LSB+:MISS_W] = cfg_r.delete_misses;
      end
      SEL_COUNTER: read_value = counter_r[decode_now.index];
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_r <= SEL_NONE;
      rdata_r <= '0;
      error_r <= 1'b0;
      pready_r <= 1'b0;
    end else begin
      pready_r <= setup;
      if (setup) begin
        sel_r   <= decode_now.sel;
        rdata_r <= i_apb_pwrite ? '0 : read_value;
        error_r <= error_setup;
      end
    end
  end

  // Commands
  logic ctrl_write;
  logic push;
  logic track_clear;
  logic count_clear;

  assign ctrl_write = write && sel_r == SEL_CTRL;
  assign push = ctrl_write && wdata[CTRL_PUSH] && !wdata[CTRL_ABORT];
  assign track_clear = ctrl_write && wdata[CTRL_TRACK_CLEAR] && !wdata[CTRL_ABORT];
  assign count_clear = ctrl_write && wdata[CTRL_COUNT_CLEAR];

  // Job registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_r  <= '0;
      track_r <= '0;
    end else if (write) begin
      case (sel_r)
        SEL_LIST_LO: list_r[LO_TOP:ADDR_LO] <= wdata[LO_TOP:ADDR_LO];
        SEL_LIST_HI: list_r[ADDR_W-1:32] <= wdata[HI_W-1:0];
        SEL_TRACK_LO: track_r[LO_TOP:ADDR_LO] <= wdata[LO_TOP:ADDR_LO];
        SEL_TRACK_HI: track_r[ADDR_W-1:32] <= wdata[HI_W-1:0];
        default: ;
      endcase
    end
  end

  // Configuration registers
  always_comb begin
    cfg_nxt = cfg_r;
    if (write) begin
      case (sel_r)
        SEL_TAU_SCALE: cfg_nxt.tau_scale = wdata[TAU_SCALE_W-1:0];
        SEL_QV: cfg_nxt.qv = wdata;
        SEL_QR: cfg_nxt.qr = wdata;
        SEL_R_RANGE: cfg_nxt.r_range = wdata[VAR_W-1:0];
        SEL_R_VEL: cfg_nxt.r_vel = wdata[VAR_W-1:0];
        SEL_P0_RANGE: cfg_nxt.p0_range = wdata[VAR_W-1:0];
        SEL_P0_VEL: cfg_nxt.p0_vel = wdata[VAR_W-1:0];
        SEL_GATE: cfg_nxt.gate = wdata[GATE_W-1:0];
        SEL_P_LIMIT: cfg_nxt.p_limit = wdata[P_LIMIT_W-1:0];
        SEL_GAP_LIMIT: cfg_nxt.gap_limit = wdata[GAP_LIMIT_W-1:0];
        SEL_TRACK_CFG: begin
          cfg_nxt.confirm_m = wdata[CONFIRM_M_LSB+:CONFIRM_W];
          cfg_nxt.confirm_n = wdata[CONFIRM_N_LSB+:CONFIRM_W];
          cfg_nxt.delete_misses = wdata[DELETE_MISSES_LSB+:MISS_W];
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= CFG_RESET;
    end else begin
      cfg_r <= cfg_nxt;
    end
  end

  // Job queue. ABORT empties it through the FIFO's synchronous reset, in the
  // cycle after its setup phase.
  lh_trk_job_t job_new;
  logic queue_rst_n;
  logic start;

  assign job_new.list_addr = list_r;
  assign job_new.track_addr = track_r;
  assign queue_rst_n = i_rst_n && !abort_setup;

  lh_fifo #(
      .WIDTH($bits(lh_trk_job_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(queue_rst_n),
      .i_push (push),
      .i_wdata(job_new),
      .i_pop  (start),
      .o_rdata(queue_head),
      .o_empty(queue_empty),
      .o_full (queue_full),
      .o_count(queued)
  );

  // An ABORT in its setup phase holds the start, because the queued job it
  // meets must never run.
  assign start = phase_r == PH_IDLE && !queue_empty && !abort_setup;

  // Abort. The pulse leaves in the setup cycle itself, so that the units
  // issue nothing from the next edge on. It comes once per job, and not in
  // the cycle the job ends.
  logic abort_fire;
  logic stopping;

  assign abort_fire = abort_setup && running && !i_job_done && !aborted_r;
  assign stopping   = abort_fire || aborted_r;

  // Phase sequencer
  logic job_start_nxt;
  logic predict_start_nxt;
  logic assoc_start_nxt;
  logic update_start_nxt;
  logic finish_nxt;
  logic clear_nxt;

  always_comb begin
    phase_nxt = phase_r;
    job_start_nxt = 1'b0;
    predict_start_nxt = 1'b0;
    assoc_start_nxt = 1'b0;
    update_start_nxt = 1'b0;
    finish_nxt = 1'b0;
    clear_nxt = 1'b0;
    case (phase_r)
      PH_IDLE: begin
        if (start) begin
          phase_nxt = PH_FETCH;
          job_start_nxt = 1'b1;
        end else if (track_clear) begin
          phase_nxt = PH_CLEAR;
          clear_nxt = 1'b1;
        end
      end
      PH_FETCH: begin
        if (i_fetch_done) begin
          if (i_fetch_result.usable && !stopping) begin
            phase_nxt = PH_PREDICT;
            predict_start_nxt = 1'b1;
          end else if (abort_fire) begin
            phase_nxt = PH_STOP;
          end else begin
            phase_nxt  = PH_FINISH;
            finish_nxt = 1'b1;
          end
        end
      end
      PH_PREDICT: begin
        if (stopping) begin
          phase_nxt = PH_STOP;
        end else if (i_predict_done) begin
          phase_nxt = PH_ASSOC;
          assoc_start_nxt = 1'b1;
        end
      end
      PH_ASSOC: begin
        if (stopping) begin
          phase_nxt = PH_STOP;
        end else if (i_assoc_done) begin
          phase_nxt = PH_UPDATE;
          update_start_nxt = 1'b1;
        end
      end
      PH_UPDATE: begin
        if (i_update_done) begin
          if (abort_fire) begin
            phase_nxt = PH_STOP;
          end else begin
            phase_nxt  = PH_FINISH;
            finish_nxt = 1'b1;
          end
        end
      end
      PH_STOP: begin
        phase_nxt  = PH_FINISH;
        finish_nxt = 1'b1;
      end
      PH_FINISH: begin
        if (i_job_done) phase_nxt = PH_IDLE;
      end
      PH_CLEAR: begin
        if (i_clear_done) phase_nxt = PH_IDLE;
      end
      default: phase_nxt = PH_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PH_IDLE;
      job_start_r <= 1'b0;
      predict_start_r <= 1'b0;
      assoc_start_r <= 1'b0;
      update_start_r <= 1'b0;
      finish_r <= 1'b0;
      clear_r <= 1'b0;
      aborted_r <= 1'b0;
    end else begin
      phase_r <= phase_nxt;
      job_start_r <= job_start_nxt;
      predict_start_r <= predict_start_nxt;
      assoc_start_r <= assoc_start_nxt;
      update_start_r <= update_start_nxt;
      finish_r <= finish_nxt;
      clear_r <= clear_nxt;
      if (start) aborted_r <= 1'b0;
      else if (abort_fire) aborted_r <= 1'b1;
    end
  end

  // The job takes the configuration as it stands in its start cycle, which
  // includes a write whose access phase is the cycle before.
  always_ff @(posedge i_clk) begin
    if (start) begin
      job_r <= queue_head;
      cfg_copy_r <= cfg_nxt;
    end
  end

  // Clock gate request, open from the first pulse to the cycle after the end
  logic job_end;
  logic clear_end;

  assign job_end   = i_job_done && phase_r == PH_FINISH;
  assign clear_end = i_clear_done && clearing;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cg_en_r <= 1'b0;
    end else begin
      cg_en_r <= phase_nxt != PH_IDLE || job_end || clear_end || cg_force_nxt;
    end
  end

  // List time stamp and commit counts of the running job
  logic [TIME_W-1:0] info_time_r;
  logic [TRACK_COUNT_W-1:0] births_r;
  logic [TRACK_COUNT_W-1:0] deletions_r;
  logic [COUNT_W-1:0] refused_r;

  always_ff @(posedge i_clk) begin
    if (i_info_valid) info_time_r <= i_info.time_stamp;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      births_r <= '0;
      deletions_r <= '0;
      refused_r <= '0;
    end else if (i_update_done) begin
      births_r <= i_update_result.births;
      deletions_r <= i_update_result.deletions;
      refused_r <= i_update_result.refused;
    end
  end

  // Table state. A clear and the commit never meet, and software writes
  // ID_NEXT only while the block is idle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_end) begin
      id_next_r <= ID_NEXT_RESET;
      last_ts_r <= '0;
      last_ts_valid_r <= 1'b0;
      live_r <= '0;
    end else if (i_update_done) begin
      id_next_r <= i_update_result.id_next;
      last_ts_r <= info_time_r;
      last_ts_valid_r <= 1'b1;
      live_r <= i_update_result.live;
    end else if (write && sel_r == SEL_ID_NEXT) begin
      id_next_r <= wdata[ID_COUNT_W-1:0];
    end
  end

  // Interrupts and last flags
  logic job_error;
  logic [NUM_IRQ-1:0] irq_event;
  logic [NUM_IRQ-1:0] irq_clear;
  logic [NUM_IRQ-1:0] irq_status_nxt;
  logic [NUM_IRQ-1:0] irq_enable_nxt;

  assign job_error = i_done_flags.aborted || i_done_flags.axi_error || i_done_flags.input_bad
      || i_done_flags.stale || i_done_header_error;
  assign irq_event[IRQ_JOB_DONE] = job_end;
  assign irq_event[IRQ_ERROR] = job_end && job_error;
  assign irq_event[IRQ_CLEAR_DONE] = clear_end;
  assign irq_clear = (write && sel_r == SEL_IRQ_STATUS) ? wdata[NUM_IRQ-1:0] : '0;
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_event;
  assign irq_enable_nxt = (write && sel_r == SEL_IRQ_ENABLE) ? wdata[NUM_IRQ-1:0] : irq_enable_r;
  assign cg_force_nxt = (write && sel_r == SEL_CG_CTRL) ? wdata[0] : cg_force_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r <= 1'b0;
      cg_force_r <= 1'b0;
      last_flags_r <= '0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r <= |(irq_status_nxt & irq_enable_nxt);
      cg_force_r <= cg_force_nxt;
      if (job_end) last_flags_r <= {i_done_header_error, i_done_flags[FLAGS_W-1:0]};
    end
  end

  // Counters
  logic [NUM_COUNTERS-1:0][31:0] counter_add;

  always_comb begin
    counter_add = '0;
    counter_add[CNT_JOBS] = 32'(job_end);
    if (job_end) begin
      counter_add[CNT_BIRTHS] = 32'(births_r);
      counter_add[CNT_DELETIONS] = 32'(deletions_r);
      counter_add[CNT_REFUSED] = 32'(refused_r);
    end
    counter_add[CNT_BUSY] = 32'(running || clearing);
    counter_add[CNT_AXI_ERRORS] = 32'(i_fetch_axi_error) + 32'(i_wr_axi_error);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || count_clear) begin
      counter_r <= '0;
    end else begin
      for (int c = 0; c < NUM_COUNTERS; c++) counter_r[c] <= counter_r[c] + counter_add[c];
    end
  end

  // Outputs
  assign o_job_start = job_start_r;
  assign o_job = job_r;
  assign o_cfg = cfg_copy_r;
  assign o_abort = abort_fire;
  assign o_predict_start = predict_start_r;
  assign o_assoc_start = assoc_start_r;
  assign o_update_start = update_start_r;
  assign o_finish = finish_r;
  assign o_clear = clear_r;
  assign o_last_ts = last_ts_r;
  assign o_last_ts_valid = last_ts_valid_r;
  assign o_id_next = id_next_r;
  assign o_cg_en = cg_en_r;
  assign o_irq = irq_r;

  logic unused;
  assign unused = ^{
      i_apb_pprot,
      i_done_flags[APB_DATA_W-1:FLAGS_W],
      i_info.open,
      i_info.seq,
      i_info.m,
      i_info.range_start,
      i_fetch_result,
      i_update_result.assignments,
      i_update_result.confirmed,
      i_update_result.saturated,
      i_update_result.births_refused,
      i_update_result.gap
  };

`ifndef SYNTHESIS
  a_phase_pulses_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_job_start, o_predict_start, o_assoc_start, o_update_start, o_finish, o_clear}
  ));

  a_commit_needs_usable_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_update_start |-> i_fetch_result.usable && phase_r == PH_UPDATE);

  a_no_start_after_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_predict_start || o_assoc_start || o_update_start) |-> !aborted_r);

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queued <= QUEUE_COUNT_W'(QUEUE_DEPTH));

  a_push_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !queue_full);

  a_abort_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_abort |-> running && !aborted_r && !i_job_done);

  a_abort_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_abort |=> aborted_r);

  a_abort_in_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_abort |-> setup && !error_setup);

  a_job_and_clear_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(start && track_clear));

  a_fetch_done_in_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fetch_done |-> phase_r == PH_FETCH);

  a_predict_done_in_predict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_predict_done |-> phase_r inside {PH_PREDICT, PH_STOP});

  a_assoc_done_in_assoc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_assoc_done |-> phase_r inside {PH_ASSOC, PH_STOP});

  a_update_done_in_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_update_done |-> phase_r == PH_UPDATE);

  a_job_done_in_finish :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_done |-> phase_r == PH_FINISH);

  a_clear_done_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear_done |-> clearing);

  a_gate_open_for_pulses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_job_start || o_predict_start || o_assoc_start || o_update_start || o_finish || o_clear
       || o_abort) |-> o_cg_en);

  a_gate_open_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (running || clearing) |-> o_cg_en);

  a_id_next_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) id_next_r != '0);
`endif

endmodule
