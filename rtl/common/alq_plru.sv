module alq_plru #(
    parameter int unsigned WAYS = 16,
    localparam int unsigned WayWidth = $clog2(WAYS),
    localparam int unsigned StateWidth = WAYS - 1
) (
    input logic [StateWidth-1:0] state_i,
    input logic [      WAYS-1:0] valid_i,
    input logic [      WAYS-1:0] mask_i,

    output logic [    WAYS-1:0] victim_o,
    output logic [WayWidth-1:0] victim_way_o,
    output logic                none_o,

    input  logic [  WayWidth-1:0] touch_way_i,
    output logic [StateWidth-1:0] state_o
);

  // heap-ordered tree: node n has children 2n+1 and 2n+2, and way w is leaf
  // WAYS-1+w. A node bit of 1 points the victim search at its right subtree.
  localparam int unsigned Nodes = 2 * WAYS - 1;

  if (WAYS < 2 || (WAYS & (WAYS - 1)) != 0) begin : g_bad_ways
    $error("alq_plru: WAYS must be a power of two of at least 2");
  end

  logic [   Nodes-1:0] allowed;
  logic [    WAYS-1:0] free;
  logic [    WAYS-1:0] first_free;
  logic [WayWidth-1:0] plru_way;
  logic [    WAYS-1:0] victim;

  // subtrees holding an allowed way; node n at depth d covers WAYS >> d leaves
  for (genvar depth = 0; depth < WayWidth; depth++) begin : g_depth
    for (genvar index = 0; index < (1 << depth); index++) begin : g_node
      localparam int unsigned Span = WAYS >> depth;
      assign allowed[(1<<depth)-1+index] = (mask_i[index*Span+:Span] != '0);
    end
  end

  for (genvar way = 0; way < WAYS; way++) begin : g_leaf
    assign allowed[WAYS-1+way] = mask_i[way];
  end

  // tree walk that never enters a subtree without an allowed way
  always_comb begin
    int unsigned node;
    logic go_right;
    node = 0;
    plru_way = '0;
    for (int unsigned level = 0; level < WayWidth; level++) begin
      go_right = state_i[node] ? allowed[2*node+2] : !allowed[2*node+1];
      plru_way[WayWidth-1-level] = go_right;
      node = go_right ? 2 * node + 2 : 2 * node + 1;
    end
  end

  // lowest invalid allowed way first
  assign free = ~valid_i & mask_i;
  assign first_free = free & (~free + 1'b1);
  assign victim = (free != '0) ? first_free : (WAYS'(1) << plru_way);

  always_comb begin
    victim_way_o = '0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (victim[way]) begin
        victim_way_o = victim_way_o | WayWidth'(way);
      end
    end
  end

  assign none_o   = (mask_i == '0);
  assign victim_o = none_o ? '0 : victim;

  // touch points every node on the way's path away from it
  always_comb begin
    int unsigned node;
    state_o = state_i;
    node = 0;
    for (int unsigned level = 0; level < WayWidth; level++) begin
      state_o[node] = !touch_way_i[WayWidth-1-level];
      node = touch_way_i[WayWidth-1-level] ? 2 * node + 2 : 2 * node + 1;
    end
  end

endmodule
