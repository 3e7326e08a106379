// Share test of the class arbiter: saturated classes are served in proportion to their quanta.
module tb_hnt_tx_arb_drr;
  import hnt_pkg::*;

  localparam int unsigned Classes = 4;
  localparam int unsigned Cw = $clog2(Classes);
  localparam int unsigned Quantum[Classes] = '{96, 24, 160, 40};
  localparam int unsigned MaxSize[Classes] = '{132, 4, 131, 5};
  localparam int unsigned MinSize[Classes] = '{1, 3, 4, 4};
  localparam int unsigned Grants = 6000;

  // A class may lag or lead its fair share by one quantum and one TLP, so two
  // classes differ by at most the sum of both margins, in quanta.

  logic                            clk;
  logic                            rst_n;
  logic                            enable;
  logic [Classes-1:0]              cand;
  logic [Classes-1:0][   TlpDwW:0] size;
  logic [Classes-1:0][Classes-1:0] pair;
  logic [Classes-1:0][   TlpDwW:0] second_size;
  logic                            grant;
  logic [     Cw-1:0]              grant_class;
  logic                            second;
  logic [     Cw-1:0]              second_class;

  hnt_tx_arb_drr #(
      .Classes   (Classes),
      .QuantumP  (Quantum[0]),
      .QuantumNp (Quantum[1]),
      .QuantumCpl(Quantum[2]),
      .QuantumMsg(Quantum[3])
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear_i       (1'b0),
      .enable_i      (enable),
      .cand_i        (cand),
      .size_i        (size),
      .pair_i        (pair),
      .second_size_i (second_size),
      .grant_o       (grant),
      .grant_class_o (grant_class),
      .second_o      (second),
      .second_class_o(second_class)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // HEAD SIZES
  function automatic logic [TlpDwW:0] new_size(int unsigned c);
    return (TlpDwW + 1)'($urandom_range(MaxSize[c], MinSize[c]));
  endfunction

  longint unsigned served       [Classes];
  int unsigned     grants_taken;
  int unsigned     errors;

  initial begin
    errors       = 0;
    grants_taken = 0;
    for (int c = 0; c < Classes; c++) begin
      served[c] = 0;
      size[c]   = new_size(c);
    end
    rst_n       = 1'b0;
    enable      = 1'b0;
    cand        = '1;
    pair        = '0;
    second_size = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // SATURATED RUN
    // Every class always has a head. The enable drops now and then, which
    // must change nothing but the pace.
    while (grants_taken < Grants) begin
      @(negedge clk);
      enable = ($urandom_range(99, 0) < 85);
      #0;
      if (grant) begin
        if (second) begin
          $error("second grant with no pair offered");
          errors++;
        end
        served[grant_class] += longint'(size[grant_class]);
        size[grant_class] = new_size(grant_class);
        grants_taken++;
      end else if (enable) begin
        $error("no grant although every class has a head");
        errors++;
      end
    end

    // SHARES
    begin
      real rounds[Classes];
      real margin[Classes];
      for (int c = 0; c < Classes; c++) begin
        rounds[c] = real'(served[c]) / real'(Quantum[c]);
        margin[c] = 1.0 + real'(MaxSize[c]) / real'(Quantum[c]);
        $display("class %0d served %0d DWs, %0.2f quanta", c, served[c], rounds[c]);
      end
      for (int a = 0; a < Classes; a++) begin
        for (int b = a + 1; b < Classes; b++) begin
          real gap;
          gap = (rounds[a] > rounds[b]) ? rounds[a] - rounds[b] : rounds[b] - rounds[a];
          if (gap > margin[a] + margin[b]) begin
            $error("classes %0d and %0d differ by %0.2f quanta, more than %0.2f", a, b, gap,
                   margin[a] + margin[b]);
            errors++;
          end
        end
      end
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
