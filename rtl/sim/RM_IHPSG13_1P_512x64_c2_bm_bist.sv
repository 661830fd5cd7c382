// Behavioral simulation model of the IHP SG13G2 SRAM macro
// RM_IHPSG13_1P_512x64_c2_bm_bist (512 x 64, bit mask, BIST port unused):
// one access per clock, registered read data, random contents at time 0.
// Simulation only; under synthesis the PDK's macro takes its place.

module RM_IHPSG13_1P_512x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 8:0] A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic        A_DLY,
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 8:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
);

  localparam int unsigned WORDS = 512;
  localparam int unsigned DATA_W = 64;

  logic [DATA_W-1:0] store[WORDS];
  logic [DATA_W-1:0] read_reg;

  // A real macro powers up with arbitrary contents: start from random data
  // (seeded by the simulator's seed) rather than X, so the model is X-free and
  // a read of an unwritten word returns plausible garbage.
  initial begin : power_up_contents
    for (int unsigned word = 0; word < WORDS; word++) begin
      store[word] = {$urandom(), $urandom()};
    end
    read_reg = {$urandom(), $urandom()};
  end

  // Write merges the masked bits; a read (or a write with A_REN, write-through)
  // loads the output register; the output holds otherwise.
  always @(posedge A_CLK) begin : port_a
    if (A_MEN && A_WEN) begin
      store[A_ADDR] <= (store[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
      if (A_REN) begin
        read_reg <= (store[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
      end
    end else if (A_MEN && A_REN) begin
      read_reg <= store[A_ADDR];
    end
  end

  assign A_DOUT = read_reg;

  // ---- assertions
`ifndef SYNTHESIS
  // The wrapper ties the BIST port inactive and the delay select to 1. Once the
  // requester's reset has reached the pins (A_MEN seen low), an access must have
  // known controls, address and (for a write) known data and mask.
  logic pins_defined;  // A_MEN has been driven low once

  initial pins_defined = 1'b0;

  always @(posedge A_CLK) begin : checks
    if (A_MEN === 1'b0) begin
      pins_defined <= 1'b1;
    end
    assert (A_BIST_EN === 1'b0)
    else $error("SRAM model: BIST enabled");
    assert ({A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN} === 4'b0 &&
            A_BIST_ADDR === '0 && A_BIST_DIN === '0 && A_BIST_BM === '0)
    else $error("SRAM model: BIST port not tied off");
    assert (A_DLY === 1'b1)
    else $error("SRAM model: A_DLY is not 1");
    assert (!pins_defined || !$isunknown(A_MEN))
    else $error("SRAM model: A_MEN unknown");
    if (pins_defined && A_MEN === 1'b1) begin
      assert (!$isunknown({A_WEN, A_REN, A_ADDR}))
      else $error("SRAM model: access with unknown control or address");
      if (A_WEN === 1'b1) begin
        assert (!$isunknown({A_DIN, A_BM}))
        else $error("SRAM model: write with unknown data or mask");
      end
    end
  end

`endif

endmodule
