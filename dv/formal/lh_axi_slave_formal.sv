// Formal AXI slave: free but legal ready, response and read data choices, with the bursts they owe
module lh_axi_slave_formal #(
    parameter bit READ_EN = 1'b1,
    parameter bit WRITE_EN = 1'b1,
    parameter int ID_W = 2,
    parameter int DATA_W = 128,
    parameter int LEN_W = 8,
    parameter int TAG_W = 1,
    parameter int READ_DEPTH = 2,
    parameter bit READ_LENGTHS = 1'b1,
    parameter int COUNT_W = 4,
    parameter bit B_AFTER_AW = 1'b1,
    parameter bit B_AFTER_LAST = 1'b1,
    localparam int NUM_ID = 2 ** ID_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read address and data
    input logic              i_axi_arvalid,
    input logic              i_axi_arready,
    input logic [ LEN_W-1:0] i_axi_arlen,
    input logic [ TAG_W-1:0] i_ar_tag,
    input logic              i_axi_rvalid,
    input logic              i_axi_rready,
    input logic [  ID_W-1:0] i_axi_rid,
    input logic [DATA_W-1:0] i_axi_rdata,
    input logic [       1:0] i_axi_rresp,
    input logic              i_axi_rlast,

    // Write address, data and response
    input logic            i_axi_awvalid,
    input logic            i_axi_awready,
    input logic [ID_W-1:0] i_axi_awid,
    input logic            i_axi_wvalid,
    input logic            i_axi_wready,
    input logic            i_axi_wlast,
    input logic            i_axi_bvalid,
    input logic            i_axi_bready,
    input logic [ID_W-1:0] i_axi_bid,
    input logic [     1:0] i_axi_bresp,

    // Open reads, oldest first, and the beat of the oldest
    output logic [   COUNT_W-1:0]            o_read_open,
    output logic [READ_DEPTH-1:0][LEN_W-1:0] o_read_len,
    output logic [READ_DEPTH-1:0][TAG_W-1:0] o_read_tag,
    output logic [     LEN_W-1:0]            o_read_beat,
    output logic                             o_rlast,
    output logic                             o_r_held,

    // Writes per ID with AW taken and no response, and bursts whose last beat is in
    output logic [ NUM_ID-1:0][COUNT_W-1:0] o_write_open,
    output logic [COUNT_W-1:0]              o_written,
    output logic                            o_b_held
);

  // Read side
  if (READ_EN) begin : g_read
    logic ar_fire;
    logic r_fire;
    logic r_done;
    logic [COUNT_W-1:0] open_r;
    logic [COUNT_W-1:0] open_slot;
    logic [READ_DEPTH-1:0][LEN_W-1:0] len_r;
    logic [READ_DEPTH-1:0][TAG_W-1:0] tag_r;
    logic [LEN_W-1:0] beat_r;
    logic last;
    logic hold_r;
    logic [ID_W-1:0] hold_id_r;
    logic [DATA_W-1:0] hold_data_r;
    logic [1:0] hold_resp_r;
    logic hold_last_r;

    assign ar_fire = i_axi_arvalid && i_axi_arready;
    assign r_fire = i_axi_rvalid && i_axi_rready;
    assign last = READ_LENGTHS ? beat_r == len_r[0] : i_axi_rlast;
    assign r_done = r_fire && last;
    assign open_slot = open_r - COUNT_W'(r_done);

    always @(posedge i_clk) begin
      if (!i_rst_n) begin
        open_r <= '0;
        beat_r <= '0;
        hold_r <= 1'b0;
      end else begin
        open_r <= open_r + COUNT_W'(ar_fire) - COUNT_W'(r_done);
        if (r_fire) beat_r <= last ? '0 : beat_r + 1'b1;
        if (r_done) begin
          for (int slot = 0; slot < READ_DEPTH - 1; slot++) begin
            len_r[slot] <= len_r[slot+1];
            tag_r[slot] <= tag_r[slot+1];
          end
        end
        if (ar_fire && open_slot < COUNT_W'(READ_DEPTH)) begin
          len_r[open_slot] <= i_axi_arlen;
          tag_r[open_slot] <= i_ar_tag;
        end
        hold_r <= i_axi_rvalid && !i_axi_rready;
      end
      hold_id_r   <= i_axi_rid;
      hold_data_r <= i_axi_rdata;
      hold_resp_r <= i_axi_rresp;
      hold_last_r <= i_axi_rlast;
    end

    assign o_read_open = open_r;
    assign o_read_len  = len_r;
    assign o_read_tag  = tag_r;
    assign o_read_beat = beat_r;
    assign o_rlast     = last;
    assign o_r_held    = hold_r;

`ifdef FORMAL
    // Data only for an open read, and held with its payload until taken
    always @(*) begin
      if (i_rst_n) begin
        if (i_axi_rvalid) assume (open_r != '0);
        if (hold_r) begin
          assume (i_axi_rvalid);
          assume (i_axi_rid == hold_id_r);
          assume (i_axi_rdata == hold_data_r);
          assume (i_axi_rresp == hold_resp_r);
          if (!READ_LENGTHS) assume (i_axi_rlast == hold_last_r);
        end
      end
    end
`endif
  end else begin : g_no_read
    assign o_read_open = '0;
    assign o_read_len  = '0;
    assign o_read_tag  = '0;
    assign o_read_beat = '0;
    assign o_rlast     = 1'b0;
    assign o_r_held    = 1'b0;
  end

  // Write side
  if (WRITE_EN) begin : g_write
    logic aw_fire;
    logic b_fire;
    logic [NUM_ID-1:0][COUNT_W-1:0] open_r;
    logic [COUNT_W-1:0] written_r;
    logic hold_r;
    logic [ID_W-1:0] hold_id_r;
    logic [1:0] hold_resp_r;

    assign aw_fire = i_axi_awvalid && i_axi_awready;
    assign b_fire  = i_axi_bvalid && i_axi_bready;

    always @(posedge i_clk) begin
      if (!i_rst_n) begin
        open_r <= '0;
        written_r <= '0;
        hold_r <= 1'b0;
      end else begin
        for (int id = 0; id < NUM_ID; id++) begin
          open_r[id] <= open_r[id] + COUNT_W'(aw_fire && i_axi_awid == ID_W'(id)) -
              COUNT_W'(b_fire && i_axi_bid == ID_W'(id));
        end
        written_r <= written_r + COUNT_W'(i_axi_wvalid && i_axi_wready && i_axi_wlast) -
            COUNT_W'(b_fire);
        hold_r <= i_axi_bvalid && !i_axi_bready;
        hold_id_r <= i_axi_bid;
        hold_resp_r <= i_axi_bresp;
      end
    end

    assign o_write_open = open_r;
    assign o_written    = written_r;
    assign o_b_held     = hold_r;

`ifdef FORMAL
    // A response only for an owed burst, held with its payload until taken
    always @(*) begin
      if (i_rst_n) begin
        if (i_axi_bvalid && B_AFTER_AW) assume (open_r[i_axi_bid] != '0);
        if (i_axi_bvalid && B_AFTER_LAST) assume (written_r != '0);
        if (hold_r) begin
          assume (i_axi_bvalid);
          assume (i_axi_bid == hold_id_r);
          assume (i_axi_bresp == hold_resp_r);
        end
      end
    end
`endif
  end else begin : g_no_write
    assign o_write_open = '0;
    assign o_written    = '0;
    assign o_b_held     = 1'b0;
  end

endmodule
