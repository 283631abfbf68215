// CRC-32C over a byte stream, one byte a cycle.
module ndp_scan_crc (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        start,    // never with a byte
    input  logic        restart,
    input  logic        enable,
    input  logic [ 7:0] data,
    output logic [31:0] crc
);

  localparam logic [31:0] POLY = 32'h82F6_3B78;  // Castagnoli, reflected

  logic [31:0] state;
  logic [31:0] seed;
  logic [31:0] state_next;

  assign seed = restart ? '1 : state;

  // ONE BYTE, LSB FIRST
  always_comb begin
    state_next = seed;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (state_next[0] ^ data[bit_index]) begin
        state_next = (state_next >> 1) ^ POLY;
      end else begin
        state_next = state_next >> 1;
      end
    end
  end

  // A byte in the same cycle as a restart is the first byte of the new CRC.
  // A start comes only between jobs, when no byte steps, so it is kept out of
  // the byte logic and off its depth.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= '1;
    end else if (enable) begin
      state <= state_next;
    end else if (start || restart) begin
      state <= '1;
    end
  end

  assign crc = ~state;

endmodule
