module alq_io_id_chain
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

    output logic [Tags-1:0] wait_o
);

  localparam int unsigned Ids = 1 << IoIdW;

  // per id, the youngest recorded line while it is not yet released
  logic [Ids-1:0][TagW-1:0] tail_tag_q;
  logic [Ids-1:0]           tail_open_q;
  logic                     tail_released;

  // a line released in the cycle that the next line of its id is recorded
  // must not leave that line waiting for it
  assign tail_released = release_i && tail_open_q[record_id_i]
      && (tail_tag_q[record_id_i] == release_tag_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_open_q <= '0;
    end else begin
      for (int id = 0; id < Ids; id++) begin
        if (record_i && (record_id_i == IoIdW'(id))) begin
          tail_open_q[id] <= 1'b1;
        end else if (release_i && (release_id_i == IoIdW'(id))
            && (tail_tag_q[id] == release_tag_i)) begin
          tail_open_q[id] <= 1'b0;
        end
      end
    end
  end

  // per line, its predecessor and whether it still waits for it
  logic [Tags-1:0][TagW-1:0] prev_q;
  logic [Tags-1:0]           wait_q;

  always_ff @(posedge clk_i) begin
    if (record_i) begin
      tail_tag_q[record_id_i] <= record_tag_i;
      prev_q[record_tag_i]    <= tail_tag_q[record_id_i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int tag = 0; tag < Tags; tag++) begin
        if (record_i && (record_tag_i == TagW'(tag))) begin
          wait_q[tag] <= tail_open_q[record_id_i] && !tail_released;
        end else if (release_i && (prev_q[tag] == release_tag_i)) begin
          wait_q[tag] <= 1'b0;
        end
      end
    end
  end

  assign wait_o = wait_q;

endmodule
