// Step arming against its mutant

module tbx_step_arm_miter (
    input logic        clk,
    input logic        rst_n,
    input logic        go,
    input logic        landed,
    input logic        win_start,
    input logic        staged,
    input logic [15:0] windows
);

  localparam int unsigned COUNT_BITS = 16;

  logic gold_armed;
  logic gold_waiting;
  logic gold_overdue;
  logic gate_armed;
  logic gate_waiting;
  logic gate_overdue;
  logic started = 1'b0;
  logic seen_go;

  tbx_step_arm #(
      .COUNT_BITS(COUNT_BITS)
  ) gold (
      .clk      (clk),
      .rst_n    (rst_n),
      .go       (go),
      .landed   (landed),
      .win_start(win_start),
      .staged   (staged),
      .windows  (windows),
      .armed    (gold_armed),
      .waiting  (gold_waiting),
      .overdue  (gold_overdue)
  );

  tbx_step_arm_gate #(
      .COUNT_BITS(COUNT_BITS)
  ) gate (
      .clk      (clk),
      .rst_n    (rst_n),
      .go       (go),
      .landed   (landed),
      .win_start(win_start),
      .staged   (staged),
      .windows  (windows),
      .armed    (gate_armed),
      .waiting  (gate_waiting),
      .overdue  (gate_overdue)
  );

  // Reset once at the start, then let reset come and go
  always_ff @(posedge clk) started <= 1'b1;

  // Note a GO since the last reset, as both sequencers do with their running flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_go <= 1'b0;
    else if (go) seen_go <= 1'b1;
  end

  // Drive the unit as both sequencers do: a legal window count, and a landing only of a staged
  // step of a sequence that GO began
  always_comb begin
    if (!started) assume (!rst_n);
    assume (windows != '0);
    assume (!landed || staged);
    assume (!landed || seen_go || go);
  end

  // Compare every output from the first cycle after a GO, which is where the sequencers read them
  always_comb begin
    if (started && rst_n && seen_go) begin
      assert (gold_armed == gate_armed);
      assert (gold_waiting == gate_waiting);
      assert (gold_overdue == gate_overdue);
      assert (gold.first_step == gate.first_step);
    end
    if (started && rst_n) assert (gold.starts == gate.starts);
  end

endmodule
