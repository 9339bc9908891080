module dcf_write_once_sva
  import dcf_pkg::*;
  import dcf_map_pkg::*;
#(
    parameter int NUM_LBAS = MAX_LBAS
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_mounted,
    input logic                          i_cmd_fire,
    input host_cmd_t                     i_cmd,
    input logic                          i_cpl_fire,
    input completion_t                   i_cpl,
    input logic                          i_update,
    input logic        [MAP_INDEX_W-1:0] i_update_lba
);

  typedef logic [MAP_INDEX_W-1:0] lba_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef tag_t tag_queue_t[$];
  typedef logic flag_queue_t[$];

  // tags in flight, writes that will run, and their writers per LBA in acceptance order
  logic        tags             [tag_t];
  flag_queue_t not_ready        [tag_t];
  host_cmd_t   writes           [tag_t];
  int          updates          [tag_t];
  tag_queue_t  writers          [lba_t];
  logic        updated          [lba_t];

  logic        owned;
  logic        repeated;
  logic        write_done;
  int          expected_updates;
  int          seen_updates;

  always_comb begin
    owned = writers.exists(i_update_lba) != 0 && writers[i_update_lba].size() != 0;
    repeated = updated.exists(i_update_lba) != 0;
    write_done = i_cpl_fire && i_cpl.status == STATUS_OK && writes.exists(i_cpl.tag) != 0;
    expected_updates = write_done ? int'(writes[i_cpl.tag].nlb) : 0;
    seen_updates = (write_done && updates.exists(i_cpl.tag) != 0) ? updates[i_cpl.tag] : 0;
  end

  // Events of each edge are applied at the following falling edge, so the properties at every
  // rising edge see the history up to the previous one.
  logic        reset_r;
  logic        update_r;
  lba_t        update_lba_r;
  logic        cpl_fire_r;
  completion_t cpl_r;
  logic        cmd_fire_r;
  logic        cmd_mounted_r;
  host_cmd_t   cmd_r;

  always_ff @(posedge i_clk) begin
    reset_r       <= !i_rst_n;
    update_r      <= i_rst_n && i_update;
    update_lba_r  <= i_update_lba;
    cpl_fire_r    <= i_rst_n && i_cpl_fire;
    cpl_r         <= i_cpl;
    cmd_fire_r    <= i_rst_n && i_cmd_fire;
    cmd_mounted_r <= i_mounted;
    cmd_r         <= i_cmd;
  end

  /* verilator lint_off BLKSEQ */
  // dynamic arrays take no nonblocking assignment
  always @(negedge i_clk) begin
    if (reset_r) begin
      tags.delete();
      not_ready.delete();
      writes.delete();
      updates.delete();
      writers.delete();
      updated.delete();
    end else begin
      if (update_r && writers.exists(update_lba_r) != 0 && writers[update_lba_r].size() != 0) begin
        updates[writers[update_lba_r][0]] += 1;
        updated[update_lba_r] = 1'b1;
      end

      // A command is a duplicate if its tag was in flight before this edge, even when the
      // completion of that tag transfers at the same edge, so commands go before completions.
      if (cmd_fire_r) begin
        if (!cmd_mounted_r) begin
          not_ready[cmd_r.tag].push_back(tags.exists(cmd_r.tag) == 0);
        end
        if (tags.exists(cmd_r.tag) == 0) begin
          tags[cmd_r.tag] = 1'b1;
          if (cmd_mounted_r && cmd_r.op == HOST_WRITE && cmd_r.nlb != '0 &&
              longint'(cmd_r.lba) + longint'(cmd_r.nlb) <= longint'(NUM_LBAS)) begin
            writes[cmd_r.tag]  = cmd_r;
            updates[cmd_r.tag] = 0;
            for (longint offset = 0; offset < longint'(cmd_r.nlb); offset++) begin
              writers[lba_t'(longint'(cmd_r.lba)+offset)].push_back(cmd_r.tag);
            end
          end
        end
      end

      // Rejections while unmounted leave in acceptance order, the tag's own command first.
      if (cpl_fire_r && cpl_r.status != STATUS_DUPLICATE_TAG) begin
        logic original;
        original = 1'b1;
        if (cpl_r.status == STATUS_NOT_READY && not_ready.exists(
                cpl_r.tag
            ) != 0 && not_ready[cpl_r.tag].size() != 0) begin
          original = not_ready[cpl_r.tag].pop_front();
          if (not_ready[cpl_r.tag].size() == 0) begin
            not_ready.delete(cpl_r.tag);
          end
        end
        if (original) begin
          if (writes.exists(cpl_r.tag) != 0) begin
            for (longint offset = 0; offset < longint'(writes[cpl_r.tag].nlb); offset++) begin
              lba_t lba;
              int   place[$];
              lba = lba_t'(longint'(writes[cpl_r.tag].lba) + offset);
              if (writers.exists(lba) != 0) begin
                place = writers[lba].find_first_index(writer) with (writer == cpl_r.tag);
                if (place.size() != 0) begin
                  if (place[0] == 0) begin
                    updated.delete(lba);
                  end
                  writers[lba].delete(place[0]);
                end
                if (writers[lba].size() == 0) begin
                  writers.delete(lba);
                end
              end
            end
            writes.delete(cpl_r.tag);
            updates.delete(cpl_r.tag);
          end
          tags.delete(cpl_r.tag);
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  assert property (i_update |-> owned)
  else $error("map update for a block that no write in flight holds");

  assert property (i_update && owned |-> !repeated)
  else $error("block of a write updated twice");

  assert property (write_done |-> seen_updates == expected_updates)
  else $error("write completed with %0d of %0d block updates", seen_updates, expected_updates);

endmodule

bind dcf_top dcf_write_once_sva #(
    .NUM_LBAS(NUM_LBAS)
) u_write_once_sva (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_mounted(mounted),
    .i_cmd_fire(i_cmd_valid && o_cmd_ready),
    .i_cmd(i_cmd),
    .i_cpl_fire(o_cpl_valid && i_cpl_ready),
    .i_cpl(o_cpl),
    .i_update  (u_map_cache.commit_return && u_map_cache.c_r.op.client == MAP_CLIENT_ALLOC &&
                u_map_cache.c_r.op.kind == MAP_UPDATE),
    .i_update_lba(u_map_cache.c_r.op.lba)
);
