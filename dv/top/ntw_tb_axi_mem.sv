module ntw_tb_axi_mem
  import ntw_pkg::*;
  import ntw_tb_pkg::*;
#(
  parameter int unsigned Index = 0
) (
  input logic clk,
  input logic rst_n,
  input logic aw_valid,
  output logic aw_ready,
  input axi_ax_t aw,
  input logic w_valid,
  output logic w_ready,
  input axi_w_t w,
  output logic b_valid,
  input logic b_ready,
  output axi_b_t b,
  input logic ar_valid,
  output logic ar_ready,
  input axi_ax_t ar,
  output logic r_valid,
  input logic r_ready,
  output axi_r_t r
);

  typedef struct {
    axi_id_t id;
    line_addr_t line_addr;
    longint unsigned due;
    bit faulty;
    int failing;
  } pending_t;

  typedef struct {
    line_addr_t line_addr;
    axi_id_t id;
    longint unsigned taken;
    longint unsigned answered;
  } failed_read_t;

  // knobs set by the tests
  int unsigned latency = 32;
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned ar_ready_pct = 100;
  bit reorder = 1'b1;
  bit read_hold = 1'b0;
  bit read_error_line[line_addr_t];
  bit write_error_line[line_addr_t];

  // one chosen read of a line, answered with the test's response, user bit and data; the
  // reads of that line before it are counted from the moment it is armed, and the stored line
  // may be left poisoned from that read on
  bit fault_read_armed = 1'b0;
  bit fault_read_keep;
  line_addr_t fault_read_line;
  int unsigned fault_read_skip;
  axi_resp_e fault_read_resp;
  bit fault_read_user;
  line_t fault_read_data;
  int unsigned fault_reads_seen;
  bit fault_read_taken;
  axi_id_t fault_read_id;
  longint unsigned fault_read_cycle;
  longint unsigned fault_read_answered;

  // lines that answer every read with SLVERR and the test's data once the reads let through
  // are used up; each failed read is listed with its id and cycles
  int unsigned failing_pass[line_addr_t];
  // failed reads left before a line with a limit answers OKAY again
  int unsigned failing_left[line_addr_t];
  line_t failing_data[line_addr_t];
  int unsigned failing_reads_seen[line_addr_t];
  failed_read_t failed_reads[$];

  // measurements
  longint unsigned read_beats;
  longint unsigned write_beats;
  int unsigned reads_in_flight;
  int unsigned max_reads_in_flight;

  pending_t read_list[$];
  pending_t write_addr_list[$];
  axi_w_t write_data_list[$];
  pending_t write_resp_list[$];
  bit write_busy[line_addr_t];
  bit read_id_busy[axi_id_t];
  bit write_id_busy[axi_id_t];
  line_addr_t b_line;

  function automatic bit chance(int unsigned pct);
    /*verilator no_inline_task*/
    return pct >= 100 || ($urandom % 100) < pct;
  endfunction

  function automatic void check_ax(axi_ax_t ax, string channel);
    check(ax.len == 0, $sformatf("axi%0d %s len %0d, a line is one beat", Index, channel, ax.len));
    check(ax.size == 3'd6, $sformatf("axi%0d %s size %0d", Index, channel, ax.size));
    check(ax.addr[5:0] == 0, $sformatf("axi%0d %s address %h not line aligned", Index, channel,
                                       ax.addr));
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_list.delete();
      write_addr_list.delete();
      write_data_list.delete();
      write_resp_list.delete();
      write_busy.delete();
      read_id_busy.delete();
      write_id_busy.delete();
      reads_in_flight = 0;
      aw_ready <= 1'b0;
      w_ready <= 1'b0;
      ar_ready <= 1'b0;
      b_valid <= 1'b0;
      r_valid <= 1'b0;
      b <= '0;
      r <= '0;
    end else begin
      // read address
      if (ar_valid && ar_ready) begin
        pending_t entry;
        check_ax(ar, "ar");
        entry.id = ar.id;
        entry.line_addr = ar.addr[AddrWidth-1:LineOffsetWidth];
        entry.due = cycle + latency;
        entry.faulty = 1'b0;
        entry.failing = -1;
        if (failing_pass.exists(entry.line_addr)) begin
          failing_reads_seen[entry.line_addr]++;
          if (failing_pass[entry.line_addr] == 0) begin
            failed_read_t failed;
            failed.line_addr = entry.line_addr;
            failed.id = ar.id;
            failed.taken = cycle;
            failed.answered = '1;
            entry.failing = failed_reads.size();
            failed_reads.push_back(failed);
            if (failing_left.exists(entry.line_addr)) begin
              failing_left[entry.line_addr]--;
              if (failing_left[entry.line_addr] == 0) begin
                failing_left.delete(entry.line_addr);
                failing_pass.delete(entry.line_addr);
              end
            end
          end else begin
            failing_pass[entry.line_addr]--;
          end
        end
        if (fault_read_armed && entry.line_addr == fault_read_line) begin
          fault_reads_seen++;
          if (fault_read_skip == 0) begin
            entry.faulty = 1'b1;
            fault_read_armed = 1'b0;
            fault_read_taken = 1'b1;
            fault_read_id = ar.id;
            fault_read_cycle = cycle;
          end else begin
            fault_read_skip--;
          end
        end
        check(!read_id_busy.exists(ar.id), $sformatf("axi%0d read id %h reused while outstanding",
                                                     Index, ar.id));
        check(!write_busy.exists(entry.line_addr),
              $sformatf("axi%0d read of line %h while a write to it is outstanding", Index,
                        entry.line_addr));
        read_id_busy[ar.id] = 1'b1;
        read_list.push_back(entry);
        reads_in_flight = reads_in_flight + 1;
        if (reads_in_flight > max_reads_in_flight) max_reads_in_flight = reads_in_flight;
      end

      // read data, any due entry, oldest first per id
      if (r_valid && r_ready) begin
        read_beats++;
        read_id_busy.delete(r.id);
        reads_in_flight = reads_in_flight - 1;
      end
      // a held channel presents no new beat, and one already presented still waits for ready
      if (read_hold && (!r_valid || r_ready)) begin
        r_valid <= 1'b0;
      end else if (!r_valid || r_ready) begin
        int pick;
        int due_count;
        pick = -1;
        due_count = 0;
        foreach (read_list[i]) begin
          if (read_list[i].due <= cycle) begin
            due_count++;
            if (pick < 0 || (reorder && ($urandom % due_count) == 0)) pick = i;
          end
        end
        // the oldest read goes first once it is late, so every read returns within 64 cycles
        if (read_list.size() != 0 && read_list[0].due + 16 <= cycle) pick = 0;
        if (pick >= 0) begin
          axi_r_t beat;
          line_addr_t line_addr;
          line_addr = read_list[pick].line_addr;
          beat.id = read_list[pick].id;
          beat.data = device_store.read(line_addr);
          beat.user = device_store.is_poisoned(line_addr);
          beat.resp = AXI_OKAY;
          beat.last = 1'b1;
          if (read_error_line.exists(line_addr)) begin
            // the memory keeps the line poisoned after an error so refills agree
            beat.resp = AXI_SLVERR;
            read_error_line.delete(line_addr);
            device_store.set_poison(line_addr, 1'b1);
          end
          if (read_list[pick].faulty) begin
            beat.data = fault_read_data;
            beat.resp = fault_read_resp;
            beat.user = fault_read_user;
            fault_read_answered = cycle;
            if (fault_read_keep) device_store.set_poison(line_addr, 1'b1);
          end
          if (read_list[pick].failing >= 0) begin
            beat.data = failing_data[line_addr];
            beat.resp = AXI_SLVERR;
            beat.user = 1'b0;
            failed_reads[read_list[pick].failing].answered = cycle;
          end
          r <= beat;
          r_valid <= 1'b1;
          read_list.delete(pick);
        end else begin
          r_valid <= 1'b0;
        end
      end

      // write address and data pair in order
      if (aw_valid && aw_ready) begin
        pending_t entry;
        check_ax(aw, "aw");
        entry.id = aw.id;
        entry.line_addr = aw.addr[AddrWidth-1:LineOffsetWidth];
        entry.due = 0;
        entry.faulty = 1'b0;
        entry.failing = -1;
        check(!write_busy.exists(entry.line_addr),
              $sformatf("axi%0d two outstanding writes to line %h", Index, entry.line_addr));
        check(!write_id_busy.exists(aw.id), $sformatf("axi%0d write id %h reused while outstanding",
                                                      Index, aw.id));
        write_busy[entry.line_addr] = 1'b1;
        write_id_busy[aw.id] = 1'b1;
        write_addr_list.push_back(entry);
      end
      if (w_valid && w_ready) begin
        check(w.last, $sformatf("axi%0d wlast low on a one-beat write", Index));
        write_data_list.push_back(w);
        write_beats++;
      end
      if (write_addr_list.size() != 0 && write_data_list.size() != 0) begin
        pending_t entry;
        axi_w_t beat;
        entry = write_addr_list.pop_front();
        beat = write_data_list.pop_front();
        device_store.write(entry.line_addr, beat.data, beat.strb);
        device_store.set_poison(entry.line_addr, beat.user);
        entry.due = cycle + latency;
        write_resp_list.push_back(entry);
      end

      // write response
      if (b_valid && b_ready) begin
        write_id_busy.delete(b.id);
        write_busy.delete(b_line);
      end
      if (!b_valid || b_ready) begin
        int pick;
        pick = -1;
        foreach (write_resp_list[i]) begin
          if (pick < 0 && write_resp_list[i].due <= cycle) pick = i;
        end
        if (reorder && pick >= 0 && write_resp_list.size() > pick + 1 &&
            write_resp_list[pick+1].due <= cycle && ($urandom % 2) == 0) begin
          pick = pick + 1;
        end
        if (pick >= 0) begin
          axi_b_t response;
          response.id = write_resp_list[pick].id;
          response.resp = AXI_OKAY;
          if (write_error_line.exists(write_resp_list[pick].line_addr)) begin
            response.resp = AXI_SLVERR;
            write_error_line.delete(write_resp_list[pick].line_addr);
          end
          b_line <= write_resp_list[pick].line_addr;
          b <= response;
          b_valid <= 1'b1;
          write_resp_list.delete(pick);
        end else begin
          b_valid <= 1'b0;
        end
      end

      // channel readiness for the next cycle
      aw_ready <= chance(aw_ready_pct);
      w_ready <= chance(w_ready_pct);
      ar_ready <= chance(ar_ready_pct);
    end
  end

  function automatic void arm_fault_read(line_addr_t line_addr, int unsigned skip, axi_resp_e resp,
                                         bit user, line_t data, bit keep_poison);
    fault_read_line = line_addr;
    fault_read_skip = skip;
    fault_read_resp = resp;
    fault_read_user = user;
    fault_read_data = data;
    fault_read_keep = keep_poison;
    fault_reads_seen = 0;
    fault_read_taken = 1'b0;
    fault_read_armed = 1'b1;
  endfunction

  // every read of the line after the next pass reads answers SLVERR with the data given
  function automatic void fail_line_reads(line_addr_t line_addr, int unsigned pass, line_t data);
    failing_pass[line_addr] = pass;
    failing_data[line_addr] = data;
    failing_reads_seen[line_addr] = 0;
    failing_left.delete(line_addr);
  endfunction

  // an error that ends: after the next pass reads, count reads answer SLVERR, and the line then
  // reads from the store again
  function automatic void fail_line_reads_for(line_addr_t line_addr, int unsigned pass, int unsigned count,
                                              line_t data);
    check(count != 0, $sformatf("axi%0d: an error of line %h that ends needs at least one failed read", Index,
                                line_addr));
    fail_line_reads(line_addr, pass, data);
    failing_left[line_addr] = count;
  endfunction

  function automatic bit line_failing(line_addr_t line_addr);
    return failing_pass.exists(line_addr);
  endfunction

  function automatic int unsigned failed_answers(line_addr_t line_addr);
    int unsigned count;
    count = 0;
    foreach (failed_reads[i]) if (failed_reads[i].line_addr == line_addr && failed_reads[i].answered != '1) count++;
    return count;
  endfunction

  function automatic int unsigned outstanding();
    return read_list.size() + write_addr_list.size() + write_data_list.size()
         + write_resp_list.size() + (r_valid ? 1 : 0) + (b_valid ? 1 : 0);
  endfunction

endmodule
