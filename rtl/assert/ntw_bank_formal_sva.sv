module ntw_bank_formal_sva
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned TagWidth = line_tag_width(Cfg)
) (
    input logic clk,
    input logic rst_n,
    input logic [BankIdWidth-1:0] top_bank_id,
    input logic tag_wr_valid_s2,
    input line_state_e tag_wr_state_s2,
    input logic [SetIdxWidth-1:0] set_s2_q,
    input logic walk_tag_write_s2,
    input logic [TagWidth-1:0] walk_tag_s2,
    input logic [TagWidth-1:0] tag_s2_q,
    input logic do_hit_s2,
    input logic own_s2,
    // the proof's reachability points read these
    /* verilator lint_off UNUSEDSIGNAL */
    input line_state_e hit_state_s2,
    input logic do_upgrade_s2,
    input logic do_fill_s2,
    input logic do_chain_s2,
    input logic do_hold_s2,
    input logic do_snoop_answer_s2,
    input logic hit_converted_s2,
    input logic bias_bank_flip_committed,
    /* verilator lint_on UNUSEDSIGNAL */
    // the checker reads a few fields of each bus
    /* verilator lint_off UNUSEDSIGNAL */
    input logic bank_host_req_valid,
    input logic host_bank_req_ready,
    input host_req_t bank_host_req,
    input logic bank_host_wb_valid,
    input logic host_bank_wb_ready,
    input host_wb_t bank_host_wb,
    input logic host_bank_rsp_valid,
    input host_rsp_t host_bank_rsp,
    input logic host_bank_snp_valid,
    input logic bank_host_snp_ready,
    input host_snp_t host_bank_snp,
    input logic bank_host_snp_rsp_valid,
    input logic host_bank_snp_rsp_ready,
    input host_snp_rsp_t bank_host_snp_rsp,
    input logic bank_bias_req_valid,
    input logic bias_bank_req_ready,
    input bias_req_t bank_bias_req,
    input logic bias_bank_rsp_valid,
    input bias_rsp_t bias_bank_rsp,
    input logic bias_bank_op_valid,
    input logic bank_bias_op_ready,
    input line_op_t bias_bank_op
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned BankBits = $clog2(Cfg.num_banks);
  localparam int unsigned SetBits = line_set_bits(Cfg);
  localparam int unsigned SnoopIds = 1 << SnoopIdWidth;

  // a page holds whole lines, so the low line bits are not read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PageAddrWidth-1:0] page_of(input logic [LineAddrWidth-1:0] line);
    return line[LineAddrWidth-1-:PageAddrWidth];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [LineAddrWidth-1:0] write_line_s2;
  logic [LineAddrWidth-1:0] hit_line_s2;
  logic host_write_s2;
  logic device_write_s2;
  logic apply_s2;
  logic request_fire;
  logic snoop_fire;
  logic snoop_rsp_fire;
  logic bias_fire;
  logic grant_owned;
  logic release_request;
  logic convert_fire;

  assign write_line_s2 = line_of(
      top_bank_id,
      set_s2_q,
      MaxLineTagWidth'(walk_tag_write_s2 ? walk_tag_s2 : tag_s2_q),
      BankBits,
      SetBits
  );
  assign hit_line_s2 = line_of(
      top_bank_id, set_s2_q, MaxLineTagWidth'(tag_s2_q), BankBits, SetBits
  );
  assign host_write_s2 = tag_wr_valid_s2 && (tag_wr_state_s2 inside {LS_E, LS_M});
  assign device_write_s2 = tag_wr_valid_s2 && (tag_wr_state_s2 inside {LS_DC, LS_DD});
  assign apply_s2 = do_hit_s2 && own_s2;
  assign request_fire = bank_host_req_valid && host_bank_req_ready;
  assign snoop_fire = host_bank_snp_valid && bank_host_snp_ready;
  assign snoop_rsp_fire = bank_host_snp_rsp_valid && host_bank_snp_rsp_ready;
  assign bias_fire = bank_bias_req_valid && bias_bank_req_ready;
  assign grant_owned = host_bank_rsp_valid
      && (host_bank_rsp.op inside {HRSP_GRANT_E, HRSP_GRANT_M});
  assign release_request = bank_host_wb_valid && host_bank_wb_ready && !bank_host_wb.keep;
  // the tracker sends a flip's tag conversion only once the flip has committed the page to
  // device bias
  assign convert_fire = bias_bank_op_valid && bank_bias_op_ready
      && (bias_bank_op.op == LOP_TO_DEVICE);

`ifdef FORMAL
  // one line, chosen freely, is followed. Requests are known by id kind and the low index
  // bits that the configuration uses, and the proof wrapper sends snoop ids 0 and 1 only.
  localparam int unsigned IndexBits = $clog2(
      (Cfg.num_mshrs > Cfg.evict_entries) ? Cfg.num_mshrs : Cfg.evict_entries
  );
  localparam int unsigned KeyWidth = $bits(host_id_kind_e) + IndexBits;
  localparam int unsigned LookupBits = $clog2(Cfg.num_mshrs);

  function automatic logic [KeyWidth-1:0] key_of(input host_id_t id);
    return {id.kind, id.index[IndexBits-1:0]};
  endfunction

  // read_slang drops the anyconst attribute, so the followed line is a flop that holds its
  // free initial value
  logic [LineAddrWidth-1:0] watch_line_q;

  always_ff @(posedge clk) begin
    watch_line_q <= watch_line_q;
  end

  // host ownership of the line
  logic [(1<<KeyWidth)-1:0] watch_request_q;
  logic [1:0] watch_snoop_q;
  logic owned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_request_q <= '0;
      watch_snoop_q <= '0;
      owned_q <= 1'b0;
    end else begin
      if (request_fire) begin
        watch_request_q[key_of(bank_host_req.id)] <= (bank_host_req.line_addr == watch_line_q);
      end
      if (snoop_fire) begin
        watch_snoop_q[host_bank_snp.id[0]] <= (host_bank_snp.line_addr == watch_line_q);
      end
      if (grant_owned && watch_request_q[key_of(host_bank_rsp.id)]) begin
        owned_q <= 1'b1;
      end else if ((release_request && (bank_host_wb.line_addr == watch_line_q))
                   || (snoop_rsp_fire && watch_snoop_q[bank_host_snp_rsp.id[0]])) begin
        owned_q <= 1'b0;
      end
    end
  end

  // device bias of the line's page, from the bias answers to the bank's lookups
  logic [Cfg.num_mshrs-1:0] watch_lookup_q;
  logic device_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_lookup_q <= '0;
      device_q <= 1'b0;
    end else begin
      if (bias_fire) begin
        watch_lookup_q[bank_bias_req.index[LookupBits-1:0]] <=
            (bank_bias_req.page == page_of(watch_line_q));
      end
      if (bias_bank_rsp_valid && watch_lookup_q[bias_bank_rsp.index[LookupBits-1:0]]) begin
        device_q <= bias_bank_rsp.device_bias;
      end else if (convert_fire && (page_of(bias_bank_op.line_addr) == page_of(watch_line_q))) begin
        device_q <= 1'b1;
      end
    end
  end

  // reachability of the cases the depth must cover, each followed by a write applied to the
  // line: the upgrade of a shared fill, a second owning grant after a snoop took the line, a
  // flip's tag conversion, a snoop of a device-bias line and a request held on a flushed line
  logic watch_write_s2;
  logic watch_apply_s2;
  logic watch_snoop_device_s2;
  logic shared_fill_q;
  logic upgrade_q;
  logic snooped_q;
  logic regrant_q;
  logic convert_q;
  logic applied_q;
  logic hold_q;

  assign watch_write_s2 = write_line_s2 == watch_line_q;
  assign watch_apply_s2 = apply_s2 && (hit_line_s2 == watch_line_q);
  assign watch_snoop_device_s2 = do_snoop_answer_s2 && (hit_line_s2 == watch_line_q)
      && ((hit_state_s2 inside {LS_DC, LS_DD}) || hit_converted_s2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_fill_q <= 1'b0;
      upgrade_q <= 1'b0;
      snooped_q <= 1'b0;
      regrant_q <= 1'b0;
      convert_q <= 1'b0;
      applied_q <= 1'b0;
      hold_q <= 1'b0;
    end else begin
      if (do_fill_s2 && (tag_wr_state_s2 == LS_S) && watch_write_s2) begin
        shared_fill_q <= 1'b1;
      end
      if (shared_fill_q && do_upgrade_s2 && (hit_line_s2 == watch_line_q)) begin
        upgrade_q <= 1'b1;
      end
      if (owned_q && snoop_rsp_fire && watch_snoop_q[bank_host_snp_rsp.id[0]]) begin
        snooped_q <= 1'b1;
      end
      if (snooped_q && grant_owned && watch_request_q[key_of(host_bank_rsp.id)]) begin
        regrant_q <= 1'b1;
      end
      if (bias_bank_flip_committed && walk_tag_write_s2 && device_write_s2 && watch_write_s2) begin
        convert_q <= 1'b1;
      end
      if (watch_apply_s2) begin
        applied_q <= 1'b1;
      end
      if (do_hold_s2 && (hit_line_s2 == watch_line_q)) begin
        hold_q <= 1'b1;
      end
    end
  end

  logic [12:0] reach_case;

  assign reach_case = {
    applied_q && watch_snoop_device_s2,
    hold_q && watch_apply_s2,
    convert_q && watch_apply_s2,
    regrant_q && watch_apply_s2,
    upgrade_q && watch_apply_s2,
    do_hold_s2 && (hit_line_s2 == watch_line_q),
    watch_snoop_device_s2,
    bias_bank_flip_committed && walk_tag_write_s2 && device_write_s2 && watch_write_s2,
    device_q && do_chain_s2 && (hit_line_s2 == watch_line_q),
    device_q && do_fill_s2 && (tag_wr_state_s2 == LS_DD) && watch_write_s2,
    device_q && watch_apply_s2,
    snooped_q && grant_owned && watch_request_q[key_of(host_bank_rsp.id)],
    upgrade_q && host_write_s2 && watch_write_s2
  };

  // a task may ask for a subset of the cases, by bit: upgrade written E or M, second grant,
  // atomic hit, DD fill and chain on a device-bias page, flip conversion, device-bias snoop,
  // held line, then a write applied after an upgrade, a second grant, a conversion and a held
  // line's replay, and a device-bias snoop of a written line. Covers are slow to reach with
  // smtbmc on this model, so a witness task states the subset as an assertion that abc bmc3
  // breaks at the first step any of them is reached.
`ifndef BANK_REACH_CASES
`define BANK_REACH_CASES 8191
`endif
  localparam logic [12:0] Cases = 13'(`BANK_REACH_CASES);

`ifdef BANK_REACH_WITNESS
  always_comb begin
    if (rst_n) begin
      assert ((reach_case & Cases) == '0);
    end
  end
`else
  for (genvar index = 0; index < 13; index++) begin : g_reach
    if (Cases[index]) begin : g_case
      always_comb begin
        if (rst_n) begin
          cover (reach_case[index]);
        end
      end
    end
  end
`endif

  // E and M are written only under a host grant of ownership, DC and DD only in device bias,
  // and a write, atomic or group is applied only under one of the two
  // a proof task may check a subset (host ownership, device ownership, writes applied, from
  // bit 0), because the solver reaches a single property far deeper than all three at once
`ifndef BANK_OWN_CHECKS
`define BANK_OWN_CHECKS 7
`endif
  localparam logic [2:0] Checks = 3'(`BANK_OWN_CHECKS);

  always_comb begin
    if (Checks[0] && rst_n && host_write_s2 && (write_line_s2 == watch_line_q)) begin
      assert (owned_q);
    end
    if (Checks[1] && rst_n && device_write_s2 && (write_line_s2 == watch_line_q)) begin
      assert (device_q);
    end
    if (Checks[2] && rst_n && apply_s2 && (hit_line_s2 == watch_line_q)) begin
      assert (owned_q || device_q);
    end
  end
`else
  // every line is followed
  logic [LineAddrWidth-1:0] request_line[logic [$bits(host_id_t)-1:0]];
  logic [LineAddrWidth-1:0] snoop_line[SnoopIds];
  bit snoop_open[SnoopIds];
  bit snoop_crossed[SnoopIds];
  bit snoop_crossing_owned[SnoopIds];
  logic [PageAddrWidth-1:0] lookup_page[logic [MshrIdWidth-1:0]];
  bit owned[logic [LineAddrWidth-1:0]];
  bit device[logic [PageAddrWidth-1:0]];
  logic grant_any;
  logic write_owned_s2;
  logic write_device_s2;
  logic hit_owned_s2;

  assign grant_any = host_bank_rsp_valid
      && (host_bank_rsp.op inside {HRSP_GRANT_S, HRSP_GRANT_E, HRSP_GRANT_M});

  // The host's rules let a grant cross a snoop of its line, and an answer without data that
  // arrives after such a grant leaves the line granted. The updates of an edge therefore run in
  // the host's order: snoop answers and releases, then grants, then new snoops.
  // associative arrays take only blocking updates
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (rst_n) begin
      if (snoop_rsp_fire) begin
        if (snoop_crossed[bank_host_snp_rsp.id] && !bank_host_snp_rsp.has_data) begin
          owned[snoop_line[bank_host_snp_rsp.id]] = snoop_crossing_owned[bank_host_snp_rsp.id];
        end else begin
          owned[snoop_line[bank_host_snp_rsp.id]] = 1'b0;
        end
        snoop_open[bank_host_snp_rsp.id] = 1'b0;
      end
      if (release_request) begin
        owned[bank_host_wb.line_addr] = 1'b0;
      end
      if (grant_any && request_line.exists(host_bank_rsp.id)) begin
        if (grant_owned) begin
          owned[request_line[host_bank_rsp.id]] = 1'b1;
        end
        for (int unsigned id = 0; id < SnoopIds; id++) begin
          if (snoop_open[id] && (snoop_line[id] == request_line[host_bank_rsp.id])) begin
            snoop_crossed[id] = 1'b1;
            snoop_crossing_owned[id] = grant_owned;
          end
        end
      end
      if (request_fire) begin
        request_line[bank_host_req.id] = bank_host_req.line_addr;
      end
      if (snoop_fire) begin
        snoop_line[host_bank_snp.id] = host_bank_snp.line_addr;
        snoop_open[host_bank_snp.id] = 1'b1;
        snoop_crossed[host_bank_snp.id] = 1'b0;
      end
      if (bias_fire) begin
        lookup_page[bank_bias_req.index] = bank_bias_req.page;
      end
      if (bias_bank_rsp_valid && lookup_page.exists(bias_bank_rsp.index)) begin
        device[lookup_page[bias_bank_rsp.index]] = bias_bank_rsp.device_bias;
      end
      if (convert_fire) begin
        device[page_of(bias_bank_op.line_addr)] = 1'b1;
      end
    end else begin
      request_line.delete();
      lookup_page.delete();
      owned.delete();
      device.delete();
      snoop_open = '{default: 1'b0};
      snoop_crossed = '{default: 1'b0};
    end
  end
  /* verilator lint_on BLKSEQ */

  // sampled before the updates of the same edge, so a grant counts from the next cycle
  always @(negedge clk) begin
    write_owned_s2 <= owned.exists(write_line_s2) && owned[write_line_s2];
    write_device_s2 <= device.exists(page_of(write_line_s2)) && device[page_of(write_line_s2)];
    hit_owned_s2 <= (owned.exists(hit_line_s2) && owned[hit_line_s2])
        || (device.exists(page_of(hit_line_s2)) && device[page_of(hit_line_s2)]);
  end

  // The first clock edge can come before the reset synchronizer has cleared, with every flop at
  // its random start value, so the checks wait until reset has been seen at an edge.
  logic reset_seen_q;
  logic checking;

  initial begin
    reset_seen_q = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen_q;

  assert property (@(posedge clk) disable iff (!checking) host_write_s2 |-> write_owned_s2);
  assert property (@(posedge clk) disable iff (!checking) device_write_s2 |-> write_device_s2);
  assert property (@(posedge clk) disable iff (!checking) apply_s2 |-> hit_owned_s2);
`endif

endmodule

bind ntw_bank ntw_bank_formal_sva #(.Cfg(Cfg)) u_bank_formal_sva (.*);
