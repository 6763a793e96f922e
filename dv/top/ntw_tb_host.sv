module ntw_tb_host
  import ntw_pkg::*;
  import ntw_tb_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic req_valid,
  output logic req_ready,
  input host_req_t req,
  input logic wb_valid,
  output logic wb_ready,
  input host_wb_t wb,
  output logic rsp_valid,
  input logic rsp_ready,
  output host_rsp_t rsp,
  output logic ack_valid,
  input logic ack_ready,
  output host_ack_t ack,
  output logic snp_valid,
  input logic snp_ready,
  output host_snp_t snp,
  input logic snp_rsp_valid,
  output logic snp_rsp_ready,
  input host_snp_rsp_t snp_rsp
);

  typedef enum int {
    DIR_I,
    DIR_S,
    DIR_E
  } dir_e;

  typedef struct {
    host_req_op_e op;
    bit writeback;
    host_id_t id;
    line_addr_t line_addr;
    longint unsigned due;
    bit lost;
  } pending_t;

  typedef struct {
    snoop_op_e op;
    line_addr_t line_addr;
    longint unsigned due;
  } snoop_order_t;

  typedef struct {
    snoop_op_e op;
    line_addr_t line_addr;
    dir_e state;
    longint unsigned sent;
    bit modified_after;
    bit crossed;
    host_rsp_op_e crossing_grant;
    bit late;
  } snoop_out_t;

  // knobs set by the tests
  int unsigned latency = 160;
  int unsigned writeback_latency = 160;
  int unsigned extra_delay_max = 0;
  int unsigned req_ready_pct = 100;
  int unsigned wb_ready_pct = 100;
  bit hold_writebacks = 1'b0;
  int unsigned snp_rsp_ready_pct = 100;
  int unsigned exclusive_pct = 0;
  int unsigned modified_pct = 50;
  int unsigned device_data_pct = 0;
  int unsigned random_snoop_pct = 0;
`ifdef NTW_SMALL
  int unsigned snoop_bound = 3126;
`else
  int unsigned snoop_bound = 3118;
`endif
  bit bound_applies = 1'b1;
  int unsigned snoop_on_grant_delay = 0;
  // snoops outstanding at once, at most the 64 snoop ids
  int unsigned snoop_window = 60;
  real lines_per_cycle = 0.78125;
  bit check_rsp_ready = 1'b0;
  logic [AddrWidth-1:0] devmem_base;
  logic [AddrWidth-1:0] devmem_size;
  bit hold_line[line_addr_t];
  snoop_op_e snoop_on_grant[line_addr_t];
  snoop_op_e snoop_with_grant[line_addr_t];
  snoop_op_e snoop_on_upgrade[line_addr_t];
  bit snoop_data_seen[line_addr_t];
  longint unsigned snoops_late;
  longint unsigned device_snoop_data;
  line_t snoop_data[line_addr_t];
  bit snoop_poison[line_addr_t];
  bit writeback_keep[line_addr_t];
  host_req_op_e last_request[line_addr_t];
  host_rsp_op_e last_grant[line_addr_t];
  // lines granted E across a snoop answer, which the device may hold E or as the answer left them
  bit crossed_line[line_addr_t];
  // a line-serial host: no grant to a line while a snoop to it is queued or outstanding
  bit serial_lines = 1'b0;
  snoop_op_e snoop_on_request[line_addr_t];
  // device memory lines that a host CPU has written in its cache, newer than device memory
  line_t cpu_copy[line_addr_t];
  longint unsigned cpu_copy_grants;

  // directory and measurements
  dir_e directory[line_addr_t];
  line_addr_t known_lines[$];
  longint unsigned data_grants;
  // messages of both device-to-host channels
  longint unsigned requests_seen;
  longint unsigned writebacks_seen;
  longint unsigned writeback_data_seen;
  longint unsigned snoops_answered;
  longint unsigned worst_snoop_cycles;
  longint unsigned snoop_cycles[line_addr_t];

  pending_t waiting[$];
  host_rsp_t send_list[$];
  line_addr_t send_line[$];
  bit line_busy[line_addr_t];
  bit id_busy[host_id_t];
  bit wb_snooped[line_addr_t];
  line_addr_t ack_line[$];
  host_id_t ack_id[$];
  snoop_order_t snoop_list[$];
  snoop_out_t snoop_out[logic [SnoopIdWidth-1:0]];
  bit snooping_line[line_addr_t];
  real tokens;
  real wb_tokens;
  int unsigned next_snoop_id;
  bit snoop_presented;

  function automatic bit chance(int unsigned pct);
    /*verilator no_inline_task*/
    return pct >= 100 || ($urandom % 100) < pct;
  endfunction

  function automatic bit is_device(line_addr_t line_addr);
    logic [AddrWidth-1:0] addr;
    addr = {line_addr, 6'b0};
    return devmem_size != 0 && addr >= devmem_base && addr - devmem_base < devmem_size;
  endfunction

  function automatic dir_e state_of(line_addr_t line_addr);
    return directory.exists(line_addr) ? directory[line_addr] : DIR_I;
  endfunction

  function automatic void set_state(line_addr_t line_addr, dir_e state);
    if (!directory.exists(line_addr) && known_lines.size() < 65536) known_lines.push_back(line_addr);
    directory[line_addr] = state;
  endfunction

  function automatic void snoop(line_addr_t line_addr, snoop_op_e op, int unsigned delay);
    snoop_order_t order;
    order.op = op;
    order.line_addr = line_addr;
    order.due = cycle + delay;
    snoop_list.push_back(order);
  endfunction

  function automatic bit snoop_pending(line_addr_t line_addr);
    if (snooping_line.exists(line_addr)) return 1'b1;
    foreach (snoop_list[i]) if (snoop_list[i].line_addr == line_addr) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit grant_waiting(line_addr_t line_addr);
    foreach (send_line[i]) if (send_line[i] == line_addr) return 1'b1;
    foreach (ack_line[i]) if (ack_line[i] == line_addr) return 1'b1;
    return 1'b0;
  endfunction

  // a grant's kind and data follow the directory when it is sent
  function automatic host_rsp_t make_grant(pending_t entry);
    host_rsp_t message;
    bit device_line;
    bit with_data;
    device_line = is_device(entry.line_addr);
    message = '0;
    message.id = entry.id;
    unique case (entry.op)
      HREQ_RD_SHARED: begin
        message.op = chance(exclusive_pct) ? (chance(modified_pct) ? HRSP_GRANT_M : HRSP_GRANT_E)
                                           : HRSP_GRANT_S;
        with_data = !device_line || chance(device_data_pct);
      end
      HREQ_RD_OWN: begin
        message.op = chance(modified_pct) ? HRSP_GRANT_M : HRSP_GRANT_E;
        with_data = !device_line || chance(device_data_pct);
      end
      default: begin
        message.op = chance(modified_pct) ? HRSP_GRANT_M : HRSP_GRANT_E;
        // the S copy may already be gone when a snoop of the line is unanswered
        with_data = (!device_line && state_of(entry.line_addr) == DIR_I)
                 || (!device_line && snooping_line.exists(entry.line_addr))
                 || (!device_line && chance(device_data_pct));
      end
    endcase
    // the CPU's copy is the only current one, so its grant carries it, and only GRANT_S leaves
    // the host its copy
    if (device_line && cpu_copy.exists(entry.line_addr)) begin
      message.op = entry.op == HREQ_RD_SHARED ? HRSP_GRANT_S : HRSP_GRANT_M;
      message.has_data = 1'b1;
      message.data = cpu_copy[entry.line_addr];
      message.poison = 1'b0;
      return message;
    end
    if (with_data) begin
      message.has_data = 1'b1;
      if (device_line) begin
        message.data = device_store.read(entry.line_addr);
        message.poison = device_store.is_poisoned(entry.line_addr);
      end else begin
        message.data = host_store.read(entry.line_addr);
        message.poison = host_store.is_poisoned(entry.line_addr);
      end
    end
    return message;
  endfunction

  // a line has one request or one writeback outstanding at a time, over both channels
  function automatic void open_line(line_addr_t line_addr, host_id_t id, string what);
    check(!line_busy.exists(line_addr),
          $sformatf("host: %s to line %h while a message to it is outstanding", what, line_addr));
    check(!id_busy.exists(id), $sformatf("host: id %h reused while outstanding", id));
    check(id.kind != 2'd3, "host: id kind 3 sent");
    line_busy[line_addr] = 1'b1;
    id_busy[id] = 1'b1;
  endfunction

  function automatic void take_request(host_req_t message);
    pending_t entry;
    dir_e state;
    requests_seen++;
    state = state_of(message.line_addr);
    check(message.op != 2'd3, $sformatf("host: reserved request op 3 for line %h", message.line_addr));
    check(message.id.kind == HID_MSHR,
          $sformatf("host: request for line %h with id kind %0d", message.line_addr, message.id.kind));
    open_line(message.line_addr, message.id, message.op.name());
    last_request[message.line_addr] = message.op;
    if (message.op == HREQ_UPGRADE && snoop_on_upgrade.exists(message.line_addr)) begin
      snoop(message.line_addr, snoop_on_upgrade[message.line_addr], 0);
      snoop_on_upgrade.delete(message.line_addr);
    end
    if (snoop_on_request.exists(message.line_addr)) begin
      snoop(message.line_addr, snoop_on_request[message.line_addr], 0);
      snoop_on_request.delete(message.line_addr);
    end
    entry.op = message.op;
    entry.writeback = 1'b0;
    entry.id = message.id;
    entry.line_addr = message.line_addr;
    entry.due = cycle + latency + (extra_delay_max == 0 ? 0 : $urandom % (extra_delay_max + 1));
    entry.lost = 1'b0;
    unique case (message.op)
      HREQ_UPGRADE: begin
        // an UPGRADE can overtake the answer to a snoop that left the line shared
        check(state == DIR_S || wb_snooped.exists(message.line_addr) || state == DIR_I
              || snooping_line.exists(message.line_addr) || crossed_line.exists(message.line_addr),
              $sformatf("host: UPGRADE of line %h that the device holds writable (last grant %s)",
                        message.line_addr, last_grant.exists(message.line_addr) ?
                        last_grant[message.line_addr].name() : "none"));
      end
      default: ;
    endcase
    waiting.push_back(entry);
  endfunction

  // a WRITEBACK whose line a snoop took is acknowledged and its data discarded
  function automatic void take_writeback(host_wb_t message);
    pending_t entry;
    dir_e state;
    bit device_line;
    requests_seen++;
    writebacks_seen++;
    state = state_of(message.line_addr);
    device_line = is_device(message.line_addr);
    check(message.id.kind == HID_EVICT,
          $sformatf("host: WRITEBACK of line %h with id kind %0d", message.line_addr, message.id.kind));
    open_line(message.line_addr, message.id, "WRITEBACK");
    check(state == DIR_E || wb_snooped.exists(message.line_addr),
          $sformatf("host: WRITEBACK of line %h not held writable (state %s)", message.line_addr,
                    state.name()));
    check(message.has_data == !device_line,
          $sformatf("host: WRITEBACK of line %h has_data %0d for a %s line", message.line_addr,
                    message.has_data, device_line ? "device memory" : "host memory"));
    check(!(device_line && message.keep),
          $sformatf("host: WRITEBACK keep=1 for device memory line %h", message.line_addr));
    if (message.has_data) writeback_data_seen++;
    if (message.has_data && !wb_snooped.exists(message.line_addr)) begin
      host_store.write(message.line_addr, message.data, '1);
      host_store.set_poison(message.line_addr, message.poison);
    end
    wb_snooped.delete(message.line_addr);
    crossed_line.delete(message.line_addr);
    writeback_keep[message.line_addr] = message.keep;
    set_state(message.line_addr, message.keep ? DIR_E : DIR_I);
    entry.op = HREQ_RD_SHARED;
    entry.writeback = 1'b1;
    entry.id = message.id;
    entry.line_addr = message.line_addr;
    entry.due = cycle + writeback_latency;
    entry.lost = 1'b0;
    waiting.push_back(entry);
  endfunction

  function automatic void take_snoop_response(host_snp_rsp_t message);
    snoop_out_t out;
    if (!snoop_out.exists(message.id)) begin
      fail($sformatf("host: snoop response with id %0d that is not outstanding", message.id));
      return;
    end
    out = snoop_out[message.id];
    snoop_out.delete(message.id);
    snooping_line.delete(out.line_addr);
    snoops_answered++;
    if (cycle - out.sent > worst_snoop_cycles) worst_snoop_cycles = cycle - out.sent;
    snoop_cycles[out.line_addr] = cycle - out.sent;
    check(!bound_timed() || out.late || cycle - out.sent <= snoop_bound,
          $sformatf("host: snoop of line %h answered after %0d cycles (bound %0d)", out.line_addr,
                    cycle - out.sent, snoop_bound));
    if (out.op == SNP_INV) begin
      check(message.op == SRSP_I, $sformatf("host: SNP_INV of line %h answered RSP_S", out.line_addr));
    end
    snoop_data_seen[out.line_addr] = message.has_data;
    if (message.has_data) begin
      snoop_data[out.line_addr] = message.data;
      snoop_poison[out.line_addr] = message.poison;
    end
    if (message.has_data) begin
      // a device memory line the directory does not hold belongs to a device-bias page
      check(out.state == DIR_E || is_device(out.line_addr) == 1'b0 && line_busy.exists(out.line_addr)
            || is_device(out.line_addr) && out.state == DIR_I,
            $sformatf("host: snoop of line %h returned data, device held it %s", out.line_addr,
                      out.state.name()));
      // snoop data of a device memory line is the only current copy, so it goes to device memory
      if (!is_device(out.line_addr)) begin
        host_store.write(out.line_addr, message.data, '1);
        host_store.set_poison(out.line_addr, message.poison);
        wb_snooped[out.line_addr] = 1'b1;
      end else begin
        device_store.write(out.line_addr, message.data, '1);
        device_store.set_poison(out.line_addr, message.poison);
        device_snoop_data++;
        // a host-bias line the snoop took may still have its dataless WRITEBACK on the way
        if (state_of(out.line_addr) == DIR_E) wb_snooped[out.line_addr] = 1'b1;
      end
    end
    if (message.op == SRSP_S) begin
      check(out.state != DIR_I || line_busy.exists(out.line_addr),
            $sformatf("host: RSP_S for line %h the device never held", out.line_addr));
    end
    // a grant that followed the snoop's transfer is the newer state when the answer has no data
    // an answer made after a GRANT_M fill carries data, so one without data came before the grant
    // after GRANT_E it may have come from either side of the fill, so the line may also be S or I
    crossed_line.delete(out.line_addr);
    if (out.crossed && !message.has_data) begin
      set_state(out.line_addr, out.crossing_grant == HRSP_GRANT_S ? DIR_S : DIR_E);
      if (out.crossing_grant == HRSP_GRANT_E) crossed_line[out.line_addr] = 1'b1;
    end else begin
      set_state(out.line_addr, message.op == SRSP_S ? DIR_S : DIR_I);
    end
  endfunction

  // the snoop bound runs from the transfer, so the clock starts when the block takes it
  // the stated bound assumes snoop response ready held high
  function automatic bit bound_timed();
    return bound_applies && snp_rsp_ready_pct >= 100;
  endfunction

  function automatic logic [SnoopIdWidth-1:0] present_snoop(snoop_op_e op, line_addr_t line_addr);
    host_snp_t message;
    snoop_out_t out;
    while (snoop_out.exists(SnoopIdWidth'(next_snoop_id))) begin
      next_snoop_id = (next_snoop_id + 1) % (1 << SnoopIdWidth);
    end
    message.op = op;
    message.id = SnoopIdWidth'(next_snoop_id);
    message.line_addr = line_addr;
    next_snoop_id = (next_snoop_id + 1) % (1 << SnoopIdWidth);
    out.op = op;
    out.line_addr = line_addr;
    out.state = state_of(line_addr);
    out.sent = '1;
    out.modified_after = 1'b0;
    out.crossed = 1'b0;
    out.crossing_grant = HRSP_GRANT_S;
    out.late = 1'b0;
    snoop_out[message.id] = out;
    snooping_line[line_addr] = 1'b1;
    snoop_presented = 1'b1;
    snp <= message;
    snp_valid <= 1'b1;
    return message.id;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting.delete();
      send_list.delete();
      send_line.delete();
      ack_line.delete();
      ack_id.delete();
      line_busy.delete();
      id_busy.delete();
      wb_snooped.delete();
      snoop_list.delete();
      snoop_out.delete();
      snooping_line.delete();
      snoop_with_grant.delete();
      snoop_on_grant.delete();
      snoop_on_upgrade.delete();
      snoop_on_request.delete();
      hold_line.delete();
      crossed_line.delete();
      directory.delete();
      known_lines.delete();
      tokens = 0.0;
      wb_tokens = 0.0;
      req_ready <= 1'b0;
      wb_ready <= 1'b0;
      rsp_valid <= 1'b0;
      ack_valid <= 1'b0;
      ack <= '0;
      snp_valid <= 1'b0;
      snp_rsp_ready <= 1'b0;
      rsp <= '0;
      snp <= '0;
    end else begin
      snoop_presented = 1'b0;
      if (snp_rsp_valid && snp_rsp_ready) take_snoop_response(snp_rsp);

      // an unanswered snoop fails the bound once, without waiting for its answer
      if (bound_timed()) begin
        foreach (snoop_out[id]) begin
          if (snoop_out[id].sent != '1 && !snoop_out[id].late && cycle - snoop_out[id].sent > snoop_bound) begin
            snoop_out[id].late = 1'b1;
            snoops_late++;
            fail($sformatf("host: snoop %0d of line %h unanswered %0d cycles after its transfer (bound %0d)",
                           id, snoop_out[id].line_addr, cycle - snoop_out[id].sent, snoop_bound));
          end
        end
      end
      if (req_valid && req_ready) take_request(req);
      if (wb_valid && wb_ready) begin
        take_writeback(wb);
        if (wb.has_data) wb_tokens = wb_tokens - 1.0;
      end

      // each direction carries one line of data per token
      tokens = tokens + lines_per_cycle;
      if (tokens > 2.0) tokens = 2.0;
      wb_tokens = wb_tokens + lines_per_cycle;
      if (wb_tokens > 2.0) wb_tokens = 2.0;

      // grants and acknowledgements become due
      for (int i = 0; i < waiting.size(); i++) begin
        if (waiting[i].writeback && waiting[i].due <= cycle) begin
          ack_line.push_back(waiting[i].line_addr);
          ack_id.push_back(waiting[i].id);
          waiting.delete(i);
          i--;
        end else if (!waiting[i].writeback && waiting[i].due <= cycle
                     && !hold_line.exists(waiting[i].line_addr)
                     && !(serial_lines && snoop_pending(waiting[i].line_addr))) begin
          send_list.push_back('0);
          send_line.push_back(waiting[i].line_addr);
          waiting[i].due = '1;
        end
      end

      // acknowledge channel
      if (ack_valid && ack_ready) begin
        line_addr_t line_addr;
        line_addr = ack_line.pop_front();
        void'(ack_id.pop_front());
        line_busy.delete(line_addr);
        id_busy.delete(ack.id);
      end
      if (check_rsp_ready && ack_valid) begin
        check(ack_ready, "host: host_ack_ready low after the sweep");
      end
      if (!ack_valid || ack_ready) begin
        ack_valid <= 1'b0;
        if (ack_line.size() != 0) begin
          host_ack_t message;
          message.id = ack_id[0];
          ack <= message;
          ack_valid <= 1'b1;
        end
      end

      // response channel
      if (rsp_valid && rsp_ready) begin
        line_addr_t line_addr;
        line_addr = send_line.pop_front();
        void'(send_list.pop_front());
        line_busy.delete(line_addr);
        id_busy.delete(rsp.id);
        wb_snooped.delete(line_addr);
        crossed_line.delete(line_addr);
        last_grant[line_addr] = rsp.op;
        if (rsp.has_data) data_grants++;
        unique case (rsp.op)
          HRSP_GRANT_S: set_state(line_addr, DIR_S);
          HRSP_GRANT_E, HRSP_GRANT_M: set_state(line_addr, DIR_E);
          default: ;
        endcase
        // a snoop issued before this grant may meet the line after the grant, and is then
        // answered from the granted state, with data once the line is dirty
        foreach (snoop_out[id]) begin
          if (snoop_out[id].line_addr == line_addr) begin
            if (rsp.op inside {HRSP_GRANT_E, HRSP_GRANT_M}) snoop_out[id].state = DIR_E;
            if (snoop_out[id].sent != '1) begin
              snoop_out[id].crossed = 1'b1;
              snoop_out[id].crossing_grant = rsp.op;
              if (rsp.op == HRSP_GRANT_M) snoop_out[id].modified_after = 1'b1;
            end
          end
        end
        if (snoop_on_grant.exists(line_addr)) begin
          snoop(line_addr, snoop_on_grant[line_addr], snoop_on_grant_delay);
          snoop_on_grant.delete(line_addr);
        end
      end
      if (check_rsp_ready && rsp_valid) begin
        check(rsp_ready, "host: host_rsp_ready low after the sweep");
      end
      if (!rsp_valid || rsp_ready) begin
        rsp_valid <= 1'b0;
        if (send_line.size() != 0) begin
          int pick;
          pick = -1;
          foreach (waiting[i]) begin
            if (pick < 0 && waiting[i].due == '1 && waiting[i].line_addr == send_line[0]) pick = i;
          end
          if (pick >= 0) begin
            host_rsp_t message;
            message = make_grant(waiting[pick]);
            if (!message.has_data || tokens >= 1.0) begin
              line_addr_t line_addr;
              line_addr = waiting[pick].line_addr;
              if (message.has_data) tokens = tokens - 1.0;
              if (is_device(line_addr) && cpu_copy.exists(line_addr)) begin
                cpu_copy_grants++;
                if (message.op != HRSP_GRANT_S) cpu_copy.delete(line_addr);
              end
              rsp <= message;
              rsp_valid <= 1'b1;
              waiting.delete(pick);
              if (snoop_with_grant.exists(line_addr) && !snp_valid
                  && !snooping_line.exists(line_addr)) begin
                logic [SnoopIdWidth-1:0] snoop_id;
                // grant and snoop in one cycle take effect grant first
                snoop_id = present_snoop(snoop_with_grant[line_addr], line_addr);
                snoop_out[snoop_id].state = message.op == HRSP_GRANT_S ? DIR_S : DIR_E;
                snoop_with_grant.delete(line_addr);
              end
            end
          end
        end
      end

      // random snoops to lines the device may hold
      if (random_snoop_pct != 0 && known_lines.size() != 0 && chance(random_snoop_pct)) begin
        line_addr_t line_addr;
        line_addr = known_lines[$urandom % known_lines.size()];
        if (state_of(line_addr) != DIR_I) begin
          snoop(line_addr, ($urandom % 2) ? SNP_INV : SNP_SHARED, 0);
        end
      end

      // snoop channel, never ahead of a grant already issued for the line
      if (snp_valid && snp_ready) begin
        snp_valid <= 1'b0;
        if (snoop_out.exists(snp.id)) snoop_out[snp.id].sent = cycle;
      end
      if ((!snp_valid || snp_ready) && !snoop_presented) begin
        int pick;
        pick = -1;
        foreach (snoop_list[i]) begin
          if (pick < 0 && snoop_list[i].due <= cycle && !snooping_line.exists(snoop_list[i].line_addr)
              && !grant_waiting(snoop_list[i].line_addr) && snoop_out.size() < snoop_window) begin
            pick = i;
          end
        end
        if (pick >= 0) begin
          void'(present_snoop(snoop_list[pick].op, snoop_list[pick].line_addr));
          snoop_list.delete(pick);
        end
      end

      req_ready <= chance(req_ready_pct);
      wb_ready <= !hold_writebacks && chance(wb_ready_pct) && wb_tokens >= 1.0;
      snp_rsp_ready <= chance(snp_rsp_ready_pct);
    end
  end

  // a host CPU write of a device memory line that the device does not hold
  function automatic void cpu_write(line_addr_t line_addr, line_t data);
    check(is_device(line_addr) && state_of(line_addr) == DIR_I && !line_busy.exists(line_addr)
          && !snooping_line.exists(line_addr),
          $sformatf("host: CPU write of line %h, which is not a device memory line free of the device", line_addr));
    cpu_copy[line_addr] = data;
  endfunction

  function automatic int unsigned outstanding();
    return waiting.size() + ack_line.size() + snoop_out.size() + snoop_list.size()
        + (rsp_valid ? 1 : 0);
  endfunction

endmodule
