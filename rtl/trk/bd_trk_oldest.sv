module bd_trk_oldest #(
    parameter int N = 4,
    parameter int SLOTS = N
) (
    input logic [N-1:0] waiting,
    // verilator lint_off UNUSEDSIGNAL
    // the matrix is shared with the forward slots, which are not read here
    input logic [SLOTS-1:0] older[SLOTS],
    // verilator lint_on UNUSEDSIGNAL
    output logic [N-1:0] oldest
);

  always_comb begin
    for (int i = 0; i < N; i++) begin
      oldest[i] = waiting[i];
      for (int j = 0; j < N; j++) begin
        if (waiting[j] && older[j][i]) oldest[i] = 1'b0;
      end
    end
  end

endmodule
