// Ordered statistic: the K-th smallest of the training slots
//
// Every slot gets a rank, the number of slots that sort before it, where a
// tie sorts the lower slot first, so the ranks are exactly 0 to SLOTS - 1. The
// first stage registers the pairwise compares and the second counts them and
// picks the slot whose rank is K - 1. An unused slot has its key MSB set, so
// it sorts after every used one.
module lh_cfar_rank #(
    parameter  int SLOTS  = 16,
    parameter  int KEY_W  = 32,
    localparam int RANK_W = $clog2(SLOTS)
) (
    input  logic                         i_clk,
    input  logic [ SLOTS-1:0][KEY_W-1:0] i_key,
    input  logic [RANK_W-1:0]            i_rank,
    output logic [ KEY_W-2:0]            o_value
);

  localparam int VALUE_W = KEY_W - 1;

  // Pairwise compares
  logic [SLOTS-1:0][  SLOTS-1:0] first;
  logic [SLOTS-1:0][  SLOTS-1:0] first_r;
  logic [SLOTS-1:0][VALUE_W-1:0] value_r;

  always_comb begin
    first = '0;
    for (int i = 0; i < SLOTS; i++) begin
      for (int j = i + 1; j < SLOTS; j++) begin
        first[i][j] = (i_key[i] <= i_key[j]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    first_r <= first;
    for (int i = 0; i < SLOTS; i++) value_r[i] <= i_key[i][VALUE_W-1:0];
  end

  // Ranks and selection
  logic [SLOTS-1:0][RANK_W:0] rank;
  logic [VALUE_W-1:0] chosen;

  always_comb begin
    chosen = '0;
    for (int i = 0; i < SLOTS; i++) begin
      rank[i] = '0;
      for (int j = 0; j < SLOTS; j++) begin
        if (j < i) rank[i] = rank[i] + (RANK_W + 1)'(first_r[j][i]);
        else if (j > i) rank[i] = rank[i] + (RANK_W + 1)'(!first_r[i][j]);
      end
      if (rank[i] == (RANK_W + 1)'(i_rank)) chosen = chosen | value_r[i];
    end
  end

  always_ff @(posedge i_clk) begin
    o_value <= chosen;
  end

endmodule
