// Population count of an agent vector as a balanced adder tree
module wf_dir_popcount
  import wf_pkg::*;
(
    input  agent_vec_t vec,
    output ack_cnt_t   count
);

  logic [1:0] pair_sum [8];
  logic [2:0] quad_sum [4];
  logic [3:0] octet_sum[2];

  always_comb begin
    for (int unsigned index = 0; index < 8; index++) begin
      pair_sum[index] = {1'b0, vec[2*index]} + {1'b0, vec[2*index+1]};
    end
    for (int unsigned index = 0; index < 4; index++) begin
      quad_sum[index] = {1'b0, pair_sum[2*index]} + {1'b0, pair_sum[2*index+1]};
    end
    for (int unsigned index = 0; index < 2; index++) begin
      octet_sum[index] = {1'b0, quad_sum[2*index]} + {1'b0, quad_sum[2*index+1]};
    end
    count = {1'b0, octet_sum[0]} + {1'b0, octet_sum[1]};
  end

endmodule
