module mel_sched_rr #(
    parameter int unsigned N = 16,
    parameter int unsigned W = 5
) (
    input  logic [N-1:0] request,
    input  logic [W-1:0] pointer,
    output logic         any,
    output logic [W-1:0] grant
);

  logic [N-1:0] upper;

  // requests at or above the pointer win first
  always_comb begin
    for (int i = 0; i < N; i++) begin
      upper[i] = request[i] && W'(i) >= pointer;
    end
  end

  always_comb begin
    any   = |request;
    grant = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (upper != '0 ? upper[i] : request[i]) begin
        grant = W'(i);
      end
    end
  end

endmodule
