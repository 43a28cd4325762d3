// Top-two network proof

module ud_formal_top2
  import ud_pkg::*;
#(
    parameter int unsigned ValW = SumW + 1
) (
    input logic [3:0][  ValW-1:0] val_i,
    input logic [3:0][ClassW-1:0] cls_i
);

  logic [1:0] top;
  logic [1:0] runner;

  ud_decide_top2 #(
      .ValW(ValW)
  ) u_dut (
      .val_i   (val_i),
      .cls_i   (cls_i),
      .top_o   (top),
      .runner_o(runner)
  );

  // Higher score first, the lower class on a tie
  function automatic logic ahead(input logic [1:0] a, input logic [1:0] b);
    return ($signed(val_i[a]) > $signed(val_i[b])) ||
        ((val_i[a] == val_i[b]) && (cls_i[a] < cls_i[b]));
  endfunction

  always_comb begin
    // Candidates carry distinct classes
    for (int i = 0; i < 4; i++) begin
      for (int k = i + 1; k < 4; k++) begin
        assume (cls_i[i] != cls_i[k]);
      end
    end

    p_two : assert (top != runner);
    for (int k = 0; k < 4; k++) begin
      assert (2'(k) == top || ahead(top, 2'(k)));
      assert (2'(k) == top || 2'(k) == runner || ahead(runner, 2'(k)));
    end
  end

endmodule
