module alq_arb_age #(
    parameter int unsigned N = 8,
    parameter int unsigned GRANTS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [N-1:0] age_set_i,
    input logic [N-1:0] request_i,

    output logic [GRANTS-1:0][N-1:0] grant_o
);

  // only the upper triangle is stored: bit (i, j) with i < j is set while
  // requester i is older than j, so the order can never contradict itself.
  localparam int unsigned Pairs = N * (N - 1) / 2;

  function automatic int unsigned pair(int unsigned i, int unsigned j);
    return i * N - (i * (i + 1)) / 2 + (j - i - 1);
  endfunction

  logic [Pairs-1:0] older_q;
  logic [N-1:0][N-1:0] older;
  logic [N-1:0][N-1:0] blocked_by;

  // age update, lower index first on a tie
  for (genvar i = 0; i < N; i++) begin : g_row
    for (genvar j = i + 1; j < N; j++) begin : g_col
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          older_q[pair(i, j)] <= 1'b1;
        end else if (age_set_i[i] || age_set_i[j]) begin
          older_q[pair(i, j)] <= age_set_i[j];
        end
      end
    end
  end

  // full matrix, older[i][j] while i is older than j
  always_comb begin
    older = '0;
    for (int unsigned i = 0; i < N; i++) begin
      for (int unsigned j = i + 1; j < N; j++) begin
        older[i][j] = older_q[pair(i, j)];
        older[j][i] = !older_q[pair(i, j)];
      end
    end
  end

  // blocked_by[i][j] while a requesting j is older than i
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      for (int unsigned j = 0; j < N; j++) begin
        blocked_by[i][j] = request_i[j] && older[j][i];
      end
    end
  end

  // oldest, then second oldest
  always_comb begin
    grant_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      grant_o[0][i] = request_i[i] && (blocked_by[i] == '0);
    end
    if (GRANTS > 1) begin
      for (int unsigned i = 0; i < N; i++) begin
        grant_o[GRANTS-1][i] = request_i[i] && (blocked_by[i] != '0)
            && ((blocked_by[i] & (blocked_by[i] - 1'b1)) == '0);
      end
    end
  end

endmodule
