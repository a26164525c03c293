module alq_io_id_chain_chk
  import alq_pkg::*;
#(
    parameter int unsigned Tags = 32,
    parameter int unsigned TagW = $clog2(Tags)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             record_i,
    input logic [ TagW-1:0] record_tag_i,
    input logic [IoIdW-1:0] record_id_i,
    input logic             release_i,
    input logic [ TagW-1:0] release_tag_i,
    input logic [IoIdW-1:0] release_id_i,

    input logic [      Tags-1:0]           wait_q,
    input logic [      Tags-1:0][TagW-1:0] prev_q,
    input logic [(1<<IoIdW)-1:0]           tail_open_q,
    input logic [(1<<IoIdW)-1:0][TagW-1:0] tail_tag_q
);

  localparam int unsigned Ids = 1 << IoIdW;

  logic armed;

  alq_chk_arm u_arm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .armed_o(armed)
  );

  // live lines, recorded and not yet released, and their ids
  logic [Tags-1:0]            live_q;
  logic [Tags-1:0][IoIdW-1:0] id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      for (int tag = 0; tag < Tags; tag++) begin
        if (record_i && record_tag_i == TagW'(tag)) begin
          live_q[tag] <= 1'b1;
        end else if (release_i && release_tag_i == TagW'(tag)) begin
          live_q[tag] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_i) begin
      id_q[record_tag_i] <= record_id_i;
    end
  end

  // a line is recorded once and released once, in its turn
  a_record_dead :
  assert property (@(posedge clk_i) disable iff (!armed) record_i |-> !live_q[record_tag_i]);
  a_release_live :
  assert property (@(posedge clk_i) disable iff (!armed)
      release_i |-> live_q[release_tag_i] && id_q[release_tag_i] == release_id_i);
  a_release_turn :
  assert property (@(posedge clk_i) disable iff (!armed) release_i |-> !wait_q[release_tag_i]);

  // a line waits only for a live line of its own id, and an open tail is live
  for (genvar tag = 0; tag < Tags; tag++) begin : g_tag
    a_wait_live :
    assert property (@(posedge clk_i) disable iff (!armed)
        wait_q[tag] |-> live_q[tag] && live_q[prev_q[tag]] && id_q[prev_q[tag]] == id_q[tag]);
  end

  for (genvar id = 0; id < Ids; id++) begin : g_id
    a_tail_live :
    assert property (@(posedge clk_i) disable iff (!armed)
        tail_open_q[id] |-> live_q[tail_tag_q[id]] && id_q[tail_tag_q[id]] == IoIdW'(id));
  end

  // at most one line of an id free to go: each live line other than the
  // oldest of its id waits
  logic [Tags-1:0] head;
  logic [Tags-1:0] head_twin;

  always_comb begin
    for (int tag = 0; tag < Tags; tag++) begin
      head[tag] = live_q[tag] && !wait_q[tag];
    end
    for (int tag = 0; tag < Tags; tag++) begin
      head_twin[tag] = 1'b0;
      for (int other = 0; other < Tags; other++) begin
        if (other != tag && head[tag] && head[other] && id_q[other] == id_q[tag]) begin
          head_twin[tag] = 1'b1;
        end
      end
    end
  end

  a_one_head :
  assert property (@(posedge clk_i) disable iff (!armed) head_twin == '0);

endmodule

bind alq_io_id_chain alq_io_id_chain_chk #(
    .Tags(Tags),
    .TagW(TagW)
) u_alq_io_id_chain_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .record_i     (record_i),
    .record_tag_i (record_tag_i),
    .record_id_i  (record_id_i),
    .release_i    (release_i),
    .release_tag_i(release_tag_i),
    .release_id_i (release_id_i),
    .wait_q       (wait_q),
    .prev_q       (prev_q),
    .tail_open_q  (tail_open_q),
    .tail_tag_q   (tail_tag_q)
);
