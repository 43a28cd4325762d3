// Oldest context of a set

module ud_sched_oldest
  import ud_pkg::*;
(
    input  logic [NumContexts-1:0]                  set_i,
    input  logic [NumContexts-1:0][NumContexts-1:0] older_i,
    output logic [       CtxW-1:0]                  index_o,
    output logic                                    valid_o
);

  logic [NumContexts-1:0] onehot;

  // Drop every member that has an older member in the set
  always_comb begin
    for (int k = 0; k < NumContexts; k++) begin
      onehot[k] = set_i[k];
      for (int j = 0; j < NumContexts; j++) begin
        if (j != k && set_i[j] && older_i[j][k]) begin
          onehot[k] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    index_o = '0;
    for (int k = 0; k < NumContexts; k++) begin
      if (onehot[k]) begin
        index_o = index_o | CtxW'(k);
      end
    end
  end

  assign valid_o = |onehot;

endmodule
