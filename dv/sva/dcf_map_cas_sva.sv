module dcf_map_cas_sva
  import dcf_pkg::*;
  import dcf_map_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_commit,
    input logic    [MAP_INDEX_W-1:0] i_lba,
    input map_op_e                   i_kind,
    input entry_t                    i_expected,
    input entry_t                    i_desired,
    input entry_t                    i_previous,
    input entry_t                    i_entry,
    input logic                      i_changed
);

  // last committed operation per LBA, cleared by reset because dirty lines are lost then
  entry_t  last_entry   [logic [MAP_INDEX_W-1:0]];
  map_op_e last_kind    [logic [MAP_INDEX_W-1:0]];
  entry_t  last_expected[logic [MAP_INDEX_W-1:0]];
  entry_t  last_desired [logic [MAP_INDEX_W-1:0]];

  logic    known;
  entry_t  shadow;
  logic    race_lost;

  always_comb begin
    known = last_entry.exists(i_lba) != 0;
    shadow = known ? last_entry[i_lba] : ENTRY_UNMAPPED;
    race_lost = 1'b0;
    if (known && i_kind == MAP_CAS && last_kind[i_lba] == MAP_CAS) begin
      race_lost = last_expected[i_lba] == i_expected && last_desired[i_lba] != i_expected;
    end
  end

  // A commit is applied at the following falling edge, so the properties at every rising edge see
  // the commits before it.
  logic                      reset_r;
  logic                      commit_r;
  logic    [MAP_INDEX_W-1:0] lba_r;
  map_op_e                   kind_r;
  entry_t                    expected_r;
  entry_t                    desired_r;
  entry_t                    entry_r;

  always_ff @(posedge i_clk) begin
    reset_r    <= !i_rst_n;
    commit_r   <= i_rst_n && i_commit;
    lba_r      <= i_lba;
    kind_r     <= i_kind;
    expected_r <= i_expected;
    desired_r  <= i_desired;
    entry_r    <= i_entry;
  end

  /* verilator lint_off BLKSEQ */
  // dynamic arrays take no nonblocking assignment
  always @(negedge i_clk) begin
    if (reset_r) begin
      last_entry.delete();
      last_kind.delete();
      last_expected.delete();
      last_desired.delete();
    end else if (commit_r) begin
      last_entry[lba_r]    = entry_r;
      last_kind[lba_r]     = kind_r;
      last_expected[lba_r] = expected_r;
      last_desired[lba_r]  = desired_r;
    end
  end
  /* verilator lint_on BLKSEQ */

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // A double-bit error may poison an entry between two operations.
  assert property (i_commit && known |-> i_previous == shadow || i_previous == ENTRY_POISON)
  else $error("map operation saw an entry other than its predecessor left");

  assert property (i_commit && i_kind == MAP_CAS |-> i_changed == (i_previous == i_expected))
  else $error("compare-and-swap changed an entry that differs from its expected value");

  assert property (i_commit && i_kind == MAP_CAS && !i_changed |-> i_entry == i_previous)
  else $error("failed compare-and-swap carries a new value");

  assert property (i_commit && race_lost |-> !i_changed)
  else $error("two compare-and-swap operations with one expected value both won");

endmodule

bind dcf_map_cache dcf_map_cas_sva u_cas_sva (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_commit  (commit_return),
    .i_lba     (c_r.op.lba),
    .i_kind    (c_r.op.kind),
    .i_expected(c_r.op.expected),
    .i_desired (c_r.op.desired),
    .i_previous(c_r.previous),
    .i_entry   (c_r.entry),
    .i_changed (c_r.changed)
);
