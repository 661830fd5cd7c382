// Proof model of the SG13G2 macro RM_IHPSG13_1P_2048x64_c2_bm_bist, written from its
// datasheet for the proofs only: one access per clock, a write merges the bits of
// its mask, a read loads the output register, which holds otherwise. Contents and
// output start arbitrary. probe_word shows the word at probe_addr (any, fixed) to
// the harness's invariants.

module RM_IHPSG13_1P_2048x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [10:0] A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic        A_DLY,
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [10:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
);

  logic [63:0] store[2048];
  logic [63:0] read_reg;

  // A flop without reset that keeps its value: any address, fixed for the run.
  logic [10:0] probe_addr;
  logic [63:0] probe_word;

  always_ff @(posedge A_CLK) probe_addr <= probe_addr;
  assign probe_word = store[probe_addr];

  always_ff @(posedge A_CLK) begin
    if (A_MEN && A_WEN) store[A_ADDR] <= (store[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    if (A_MEN && A_REN && !A_WEN) read_reg <= store[A_ADDR];
  end

  assign A_DOUT = read_reg;

  // The wrapper ties the BIST port off and sets the delay select.
  a_bist_off :
  assert property (@(posedge A_CLK) !A_BIST_EN && !A_BIST_MEN && !A_BIST_WEN && !A_BIST_REN && A_DLY
      && !A_BIST_CLK && (A_BIST_ADDR == '0) && (A_BIST_DIN == '0) && (A_BIST_BM == '0));

endmodule
