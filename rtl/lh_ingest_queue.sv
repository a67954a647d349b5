// Announcement queue of the framer. Events wait in a delay line until the
// shifts of a finished symbol are known, and are then kept as records, each a
// run of dropped symbols of one frame closed by a data symbol, an abort entry
// or the end of the frame. Dropped symbols that arrive while a run is open
// only raise its count, and the output expands the records back into single
// entries in symbol order. Every abort is acknowledged in the place of an
// entry once everything queued before it has been taken.
module lh_ingest_queue
  import lh_pkg::*;
#(
    parameter int SHIFT_LAT = 5
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                   i_token,
    input logic                   i_data,
    input logic                   i_abort,
    input logic                   i_abort_frame,
    input logic                   i_partial,
    input logic [      CTX_W-1:0] i_ctx,
    input logic [RUN_FRAME_W-1:0] i_frame,
    input logic [      SYM_W-1:0] i_sym,
    input logic                   i_last,
    input logic                   i_bank,

    input logic                           i_shift_valid,
    input logic [NUM_CH-1:0][SHIFT_W-1:0] i_shift,

    output logic         o_sym_valid,
    input  logic         i_sym_ready,
    output lh_sym_info_t o_sym_info,
    output logic         o_abort_ack,
    output logic         o_busy
);

  localparam int COUNT_W = SYM_W + 1;
  localparam int RECORD_DEPTH = 8;
  localparam int RECORD_COUNT_W = $clog2(RECORD_DEPTH + 1);

  typedef enum logic [1:0] {
    TAIL_NONE  = 2'd0,
    TAIL_DATA  = 2'd1,
    TAIL_ABORT = 2'd2
  } tail_e;

  typedef struct packed {
    logic token;
    logic data;
    logic aborted;
    logic partial;
    logic [CTX_W-1:0] ctx;
    logic [RUN_FRAME_W-1:0] frame;
    logic [SYM_W-1:0] sym;
    logic last;
    logic bank;
  } event_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [RUN_FRAME_W-1:0] frame;
    logic [SYM_W-1:0] sym;
    logic [COUNT_W-1:0] count;
    logic last;
    tail_e tail;
    logic bank;
    logic [NUM_CH-1:0][SHIFT_W-1:0] shift;
  } record_t;

  // Event delay
  event_t event_in;
  event_t event_out;
  event_t [SHIFT_LAT-1:0] delay_r;

  always_comb begin
    event_in.token   = i_token;
    event_in.data    = i_data;
    event_in.aborted = i_abort_frame;
    event_in.partial = i_partial;
    event_in.ctx     = i_ctx;
    event_in.frame   = i_frame;
    event_in.sym     = i_sym;
    event_in.last    = i_last;
    event_in.bank    = i_bank;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_r <= '0;
    end else begin
      delay_r[0] <= event_in;
      for (int stage = 1; stage < SHIFT_LAT; stage++) delay_r[stage] <= delay_r[stage-1];
    end
  end

  assign event_out = delay_r[SHIFT_LAT-1];

  // Anything on its way to an announcement
  logic delay_busy;

  always_comb begin
    delay_busy = 1'b0;
    for (int stage = 0; stage < SHIFT_LAT; stage++) begin
      if (delay_r[stage].token || delay_r[stage].data || delay_r[stage].aborted) delay_busy = 1'b1;
    end
  end

  // Open run and output record
  logic open_valid_r;
  logic [CTX_W-1:0] open_ctx_r;
  logic [RUN_FRAME_W-1:0] open_frame_r;
  logic [SYM_W-1:0] open_sym_r;
  logic [COUNT_W-1:0] open_count_r;

  logic cur_valid_r;
  record_t cur_r;

  logic fifo_push;
  logic fifo_pop;
  logic fifo_empty;
  logic fifo_full;
  logic [RECORD_COUNT_W-1:0] fifo_count;
  record_t push_record;
  record_t head_record;

  logic steal;
  logic open_live;
  logic handshake;
  logic ack_due;

  // Nothing behind a due acknowledgement may pass it
  assign fifo_pop = !cur_valid_r && !fifo_empty && !ack_due;
  assign steal = !cur_valid_r && fifo_empty && open_valid_r && !ack_due;
  assign open_live = open_valid_r && !steal;
  assign fifo_push = event_out.data || event_out.aborted || (event_out.token && event_out.last);
  assign handshake = o_sym_valid && i_sym_ready;

  // Closing record
  always_comb begin
    push_record.ctx = event_out.ctx;
    push_record.frame = event_out.frame;
    push_record.sym = open_live ? open_sym_r : event_out.sym;
    push_record.count = (open_live ? open_count_r : '0) +
        COUNT_W'(event_out.token || (event_out.aborted && event_out.partial));
    push_record.last = event_out.last;
    if (event_out.data) push_record.tail = TAIL_DATA;
    else if (event_out.aborted) push_record.tail = TAIL_ABORT;
    else push_record.tail = TAIL_NONE;
    push_record.bank  = event_out.bank;
    push_record.shift = i_shift;
  end

  lh_fifo #(
      .WIDTH($bits(record_t)),
      .DEPTH(RECORD_DEPTH)
  ) u_records (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fifo_push),
      .i_wdata(push_record),
      .i_pop  (fifo_pop),
      .o_rdata(head_record),
      .o_empty(fifo_empty),
      .o_full (fifo_full),
      .o_count(fifo_count)
  );

  // Open run of tokens
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_valid_r <= 1'b0;
      open_count_r <= '0;
    end else if (event_out.token && !event_out.last) begin
      open_valid_r <= 1'b1;
      open_count_r <= open_live ? open_count_r + 1'b1 : COUNT_W'(1);
    end else if (fifo_push || steal) begin
      open_valid_r <= 1'b0;
      open_count_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (event_out.token && !event_out.last && !open_live) begin
      open_ctx_r   <= event_out.ctx;
      open_frame_r <= event_out.frame;
      open_sym_r   <= event_out.sym;
    end
  end

  // Output record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
      cur_r       <= '0;
    end else if (fifo_pop) begin
      cur_valid_r <= 1'b1;
      cur_r       <= head_record;
    end else if (steal) begin
      cur_valid_r <= 1'b1;
      cur_r.ctx   <= open_ctx_r;
      cur_r.frame <= open_frame_r;
      cur_r.sym   <= open_sym_r;
      cur_r.count <= open_count_r;
      cur_r.last  <= 1'b0;
      cur_r.tail  <= TAIL_NONE;
    end else if (handshake) begin
      if (cur_r.count != '0) begin
        cur_r.sym   <= cur_r.sym + 1'b1;
        cur_r.count <= cur_r.count - 1'b1;
        if (cur_r.count == COUNT_W'(1) && cur_r.tail == TAIL_NONE) cur_valid_r <= 1'b0;
      end else begin
        cur_valid_r <= 1'b0;
      end
    end
  end

  // Abort acknowledgement
  // The acknowledgement travels the delay line beside the abort's own event,
  // and then waits for the records that were stored ahead of it. Only the
  // latest abort is answered: a new abort moves the acknowledgement behind
  // everything queued so far, which also covers the older abort.
  logic [SHIFT_LAT-1:0] ack_delay_r;
  logic ack_arrive;
  logic ack_wait_r;
  logic [RECORD_COUNT_W-1:0] ack_ahead_r;

  assign ack_arrive = ack_delay_r[SHIFT_LAT-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ack_delay_r <= '0;
    else if (i_abort) ack_delay_r <= SHIFT_LAT'(1);
    else ack_delay_r <= {ack_delay_r[SHIFT_LAT-2:0], 1'b0};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_wait_r  <= 1'b0;
      ack_ahead_r <= '0;
    end else if (i_abort) begin
      ack_wait_r <= 1'b0;
    end else if (ack_arrive) begin
      ack_wait_r  <= 1'b1;
      ack_ahead_r <= fifo_count + RECORD_COUNT_W'(fifo_push) - RECORD_COUNT_W'(fifo_pop);
    end else if (o_abort_ack) begin
      ack_wait_r <= 1'b0;
    end else if (ack_wait_r && fifo_pop) begin
      ack_ahead_r <= ack_ahead_r - 1'b1;
    end
  end

  assign ack_due = ack_wait_r && (ack_ahead_r == '0) && !cur_valid_r;
  assign o_abort_ack = ack_due && i_sym_ready;

  // Entry at the head
  logic head_token;
  logic head_data;
  logic head_abort;

  assign head_token = (cur_r.count != '0);
  assign head_data = !head_token && (cur_r.tail == TAIL_DATA);
  assign head_abort = !head_token && (cur_r.tail == TAIL_ABORT);

  assign o_sym_valid = cur_valid_r;
  assign o_busy = delay_busy || open_valid_r || !fifo_empty || cur_valid_r;

  always_comb begin
    o_sym_info.tag.ctx   = cur_r.ctx;
    o_sym_info.tag.frame = cur_r.frame;
    o_sym_info.tag.sym   = cur_r.sym;
    o_sym_info.tag.token = !head_data;
    o_sym_info.tag.abort = head_abort;
    if (head_token)
      o_sym_info.tag.last = cur_r.last && (cur_r.tail == TAIL_NONE) && (cur_r.count == COUNT_W'(1));
    else o_sym_info.tag.last = cur_r.last || head_abort;
    o_sym_info.bank  = head_data && cur_r.bank;
    o_sym_info.shift = head_data ? cur_r.shift : '0;
  end

`ifndef SYNTHESIS
  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_token, i_data, i_abort_frame}
  ))
  else $error("lh_ingest_queue: two framer events in one cycle");

  a_shift_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) event_out.data |-> i_shift_valid)
  else $error("lh_ingest_queue: data symbol left the delay before its shifts");

  a_record_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> !fifo_full)
  else $error("lh_ingest_queue: record storage overflow");

  // At most two data symbols hold banks, and every live context closes its
  // frame with one record.
  a_record_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(fifo_count) <= NUM_CTX + 2)
  else $error("lh_ingest_queue: more records than banks and contexts allow");

  a_run_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (open_live && (event_out.token || event_out.data)) |->
      (event_out.frame == open_frame_r &&
       event_out.sym == open_sym_r + SYM_W'(open_count_r)))
  else $error("lh_ingest_queue: token run broken");

  a_run_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_count_r <= COUNT_W'(M_MAX))
  else $error("lh_ingest_queue: token run longer than a frame");

  a_head_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cur_valid_r |-> (head_token || cur_r.tail != TAIL_NONE))
  else $error("lh_ingest_queue: empty record at the head");

  // The abort closes any open run in the cycle its acknowledgement arrives
  a_ack_after_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ack_arrive && !i_abort) |-> (!open_valid_r || fifo_push || steal))
  else $error("lh_ingest_queue: acknowledgement ahead of an open token run");

  a_ack_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_abort_ack |-> !o_sym_valid)
  else $error("lh_ingest_queue: acknowledgement beside an entry");

  a_ack_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ack_wait_r |-> (ack_ahead_r <= fifo_count))
  else $error("lh_ingest_queue: acknowledgement behind more records than are stored");

  a_valid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_sym_valid && !i_sym_ready) |=> (o_sym_valid && $stable(
      o_sym_info
  )))
  else $error("lh_ingest_queue: announcement changed while stalled");
`endif

endmodule
