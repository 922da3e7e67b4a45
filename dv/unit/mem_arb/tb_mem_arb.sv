module tb_mem_arb;
  import bic_pkg::*;

  localparam int N = 6;
  localparam int CYCLES = 40000;

  logic i_clk = 1'b0;
  logic i_rst_n;
  logic [N-1:0] valid;
  mem_req_t [N-1:0] req;
  logic [N-1:0] ready;
  logic issue_ok;
  logic grant_valid;
  logic [$clog2(N)-1:0] grant_index;
  mem_req_t grant_req;
  logic grant_cross;
  logic [LINE_W-1:0] grant_split_len;
  logic take_tokens;

  int passed_checks = 0;
  int failed_checks = 0;
  int grants = 0;
  int mig_grants = 0;
  int worst_pass = 0;
  int seed = 1;
  int phase;

  // grants to each other source since a migration request started waiting
  int passes[N][N];

  bic_mem_arb #(
      .N(N),
      .TOKEN_W(8)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_valid          (valid),
      .i_req            (req),
      .o_ready          (ready),
      .i_issue_ok       (issue_ok),
      .i_one_id         (1'b1),
      .i_two_ids        (1'b1),
      .i_tokens         (8'd0),
      .i_token_turn     (1'b0),
      .i_unlimited      (1'b1),
      .o_grant_valid    (grant_valid),
      .o_grant_index    (grant_index),
      .o_grant_req      (grant_req),
      .o_grant_cross    (grant_cross),
      .o_grant_split_len(grant_split_len),
      .o_take_tokens    (take_tokens)
  );

  always #5 i_clk = ~i_clk;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed_checks++;
    end else begin
      failed_checks++;
      if (failed_checks <= 10) $display("ERROR cycle %0t: %s", $time / 10, what);
    end
  endtask

  function automatic mem_req_t new_req(input bit mig);
    mem_req_t r;
    r.addr = MEM_ADDR_W'({$urandom, $urandom}) & ~MEM_ADDR_W'(63);
    r.len = AXI_LEN_W'($urandom_range(0, 15));
    r.cls = mig ? CLS_MIG : CLS_HOST;
    r.ctx = CTX_W'($urandom);
    return r;
  endfunction

  // checks on the values of the cycle before the edge
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      automatic bit host_waiting = 1'b0;
      for (int s = 0; s < N; s++) begin
        if (valid[s] && req[s].cls == CLS_HOST) host_waiting = 1'b1;
      end
      check($onehot0(ready), "more than one grant");
      check((ready & ~valid) == '0, "grant without a request");
      check(issue_ok || ready == '0, "grant while issue is not allowed");
      check(!issue_ok || valid == '0 || ready != '0, "requests wait while issue is allowed");
      if (ready != '0) begin
        grants++;
        check(ready[grant_index] && grant_valid, "grant index or valid wrong");
        check(grant_req == req[grant_index], "granted request payload wrong");
        check(!host_waiting || req[grant_index].cls == CLS_HOST,
              "migration granted while a host request waits");
        if (req[grant_index].cls == CLS_MIG) begin
          mig_grants++;
          for (int s = 0; s < N; s++) begin
            if (s != grant_index && valid[s] && req[s].cls == CLS_MIG) begin
              passes[s][grant_index]++;
              if (passes[s][grant_index] > worst_pass) worst_pass = passes[s][grant_index];
              check(passes[s][grant_index] <= 1,
                    $sformatf("migration source %0d passed over twice by source %0d", s,
                              grant_index));
            end
          end
          for (int t = 0; t < N; t++) passes[grant_index][t] = 0;
        end
      end
    end
  end

  // requests held until granted, new ones with the mix of the phase
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid <= '0;
      issue_ok <= 1'b0;
    end else begin
      for (int s = 0; s < N; s++) begin
        if (!valid[s] || ready[s]) begin
          unique case (phase)
            0: begin
              valid[s] <= (s < 2);
              req[s] <= new_req(1'b1);
            end
            1: begin
              valid[s] <= ($urandom_range(0, 99) < 60);
              req[s] <= new_req($urandom_range(0, 99) < 75);
            end
            default: begin
              valid[s] <= ($urandom_range(0, 99) < 90);
              req[s] <= new_req(1'b1);
            end
          endcase
        end
      end
      unique case (phase)
        0: issue_ok <= !issue_ok;
        1: issue_ok <= ($urandom_range(0, 99) < 50);
        default: issue_ok <= ($urandom_range(0, 99) < 15);
      endcase
    end
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int s = 0; s < N; s++) begin
      for (int t = 0; t < N; t++) passes[s][t] = 0;
    end
    phase = 0;
    i_rst_n = 1'b0;
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    // two migration sources always ready, issue every other cycle
    repeat (2000) @(posedge i_clk);
    phase = 1;
    // mixed classes, issue allowed half the time
    repeat (CYCLES / 2) @(posedge i_clk);
    phase = 2;
    // migration sources only, long stalls
    repeat (CYCLES / 2) @(posedge i_clk);
    $display("MEASURE mem_arb grants %0d, migration grants %0d, most passes by one source %0d",
             grants, mig_grants, worst_pass);
    check(mig_grants > CYCLES / 20, "too few migration grants to judge the rotation");
    $display("%0d passed, %0d failed", failed_checks == 0 ? 1 : 0, failed_checks == 0 ? 0 : 1);
    $finish;
  end

  initial begin
    #((CYCLES + 3000) * 10 * 2);
    $display("ERROR watchdog");
    $display("0 passed, 1 failed");
    $finish;
  end

endmodule
