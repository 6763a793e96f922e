const
  NUM_LINES : 2;
  MAX_AGE : 1;

type
  line_t : 0..NUM_LINES-1;
  value_t : 0..MAX_AGE;

  line_class_t : enum { CLASS_DEVMEM, CLASS_HOSTMEM, CLASS_UNUSED };

  dev_state_t : enum { DEV_I, DEV_S, DEV_E, DEV_M, DEV_DC, DEV_DD };
  dir_state_t : enum { DIR_I, DIR_S, DIR_OWNER };
  cpu_state_t : enum { CPU_I, CPU_S, CPU_M };
  bias_t : enum { BIAS_HOST, BIAS_DEVICE };
  flip_t : enum { FLIP_NONE, FLIP_TO_HOST, FLIP_TO_DEVICE };

  req_op_t : enum { RD_SHARED, RD_OWN, UPGRADE };
  rsp_op_t : enum { GRANT_S, GRANT_E, GRANT_M };
  snp_op_t : enum { SNP_INV, SNP_SHARED };
  snp_way_t : enum { WAY_UNCHECKED, WAY_HOST, WAY_DEVICE };
  snp_rsp_op_t : enum { RSP_I, RSP_S };
  mshr_phase_t : enum { MSHR_IDLE, MSHR_LOOKUP, MSHR_WAIT, MSHR_FILL, MSHR_DEVREAD };

  req_t : record
    valid : boolean;
    op : req_op_t;
  end;

  wb_t : record
    valid : boolean;
    has_data : boolean;
    keep : boolean;
    data : value_t;
  end;

  rsp_t : record
    valid : boolean;
    op : rsp_op_t;
    has_data : boolean;
    data : value_t;
  end;

  snp_t : record
    valid : boolean;
    op : snp_op_t;
    after_grant : boolean;
    way : snp_way_t;
  end;

  snp_rsp_t : record
    valid : boolean;
    op : snp_rsp_op_t;
    has_data : boolean;
    data : value_t;
  end;

  mshr_t : record
    phase : mshr_phase_t;
    asked : req_op_t;
    want_write : boolean;
    want_own : boolean;
    grant : rsp_op_t;
    grant_has_data : boolean;
    grant_data : value_t;
  end;

  -- a WRITEBACK waiting for its device memory write is not yet sent
  evict_t : record
    valid : boolean;
    sent : boolean;
    data : value_t;
  end;

  dev_write_t : record
    valid : boolean;
    data : value_t;
  end;

  host_snoop_t : record
    active : boolean;
    op : snp_op_t;
  end;

var
  line_class : array [line_t] of line_class_t;

  dev_state : array [line_t] of dev_state_t;
  dev_data : array [line_t] of value_t;
  mshr : array [line_t] of mshr_t;
  evict : array [line_t] of evict_t;
  dev_write : array [line_t] of dev_write_t;

  bias : bias_t;
  flip : flip_t;
  aborted : boolean;
  loss_pending : boolean;
  owned : array [line_t] of boolean;
  acquired : array [line_t] of boolean;
  flushed : array [line_t] of boolean;

  dev_host_req : array [line_t] of req_t;
  dev_host_wb : array [line_t] of wb_t;
  host_dev_rsp : array [line_t] of rsp_t;
  host_dev_ack : array [line_t] of boolean;
  host_dev_snp : array [line_t] of snp_t;
  dev_host_snp_rsp : array [line_t] of snp_rsp_t;

  dir : array [line_t] of dir_state_t;
  host_snoop : array [line_t] of host_snoop_t;
  cpu_state : array [line_t] of cpu_state_t;
  cpu_data : array [line_t] of value_t;
  mem : array [line_t] of value_t;

-- line classes
function is_devmem(l : line_t) : boolean;
begin
  return line_class[l] = CLASS_DEVMEM;
end;

function is_used(l : line_t) : boolean;
begin
  return line_class[l] != CLASS_UNUSED;
end;

function device_bias(l : line_t) : boolean;
begin
  return is_devmem(l) & bias = BIAS_DEVICE;
end;

function flip_to_device(l : line_t) : boolean;
begin
  return is_devmem(l) & flip = FLIP_TO_DEVICE;
end;

function dev_valid(s : dev_state_t) : boolean;
begin
  return s != DEV_I;
end;

function dev_writable(s : dev_state_t) : boolean;
begin
  return s = DEV_E | s = DEV_M | s = DEV_DC | s = DEV_DD;
end;

function dev_dirty(s : dev_state_t) : boolean;
begin
  return s = DEV_M | s = DEV_DD;
end;

-- E and M left on a device-bias page until the conversion walk reaches them
function unconverted(l : line_t) : boolean;
begin
  return device_bias(l) & (dev_state[l] = DEV_E | dev_state[l] = DEV_M);
end;

function line_busy(l : line_t) : boolean;
begin
  return evict[l].valid | dev_write[l].valid;
end;

function page_snoop_checked() : boolean;
begin
  return exists m : line_t do
    is_devmem(m) & host_dev_snp[m].valid & host_dev_snp[m].way != WAY_UNCHECKED
  endexists;
end;

-- data is held as its age in writes, so a copy of age 0 holds the latest write
procedure age(var v : value_t);
begin
  if !isundefined(v) & v < MAX_AGE then
    v := v + 1;
  endif;
end;

procedure write_line(l : line_t);
begin
  age(dev_data[l]);
  age(cpu_data[l]);
  age(mem[l]);
  age(evict[l].data);
  age(dev_write[l].data);
  age(mshr[l].grant_data);
  age(dev_host_wb[l].data);
  age(host_dev_rsp[l].data);
  age(dev_host_snp_rsp[l].data);
end;

-- channel helpers
procedure send_req(l : line_t; op : req_op_t);
begin
  assert !dev_host_req[l].valid "request slot already full";
  dev_host_req[l].valid := true;
  dev_host_req[l].op := op;
end;

procedure send_wb(l : line_t; has_data : boolean; keep : boolean; data : value_t);
begin
  assert !dev_host_wb[l].valid "writeback slot already full";
  assert !device_bias(l) "WRITEBACK for a line of a device-bias page";
  dev_host_wb[l].valid := true;
  dev_host_wb[l].has_data := has_data;
  dev_host_wb[l].keep := keep;
  if has_data then
    dev_host_wb[l].data := data;
  else
    undefine dev_host_wb[l].data;
  endif;
end;

procedure send_rsp(l : line_t; op : rsp_op_t; has_data : boolean; data : value_t);
begin
  assert !host_dev_rsp[l].valid "response slot already full";
  host_dev_rsp[l].valid := true;
  host_dev_rsp[l].op := op;
  host_dev_rsp[l].has_data := has_data;
  if has_data then
    host_dev_rsp[l].data := data;
  else
    undefine host_dev_rsp[l].data;
  endif;
end;

procedure send_snp(l : line_t; op : snp_op_t);
begin
  assert !host_dev_snp[l].valid & !host_snoop[l].active "second snoop to one line";
  host_dev_snp[l].valid := true;
  host_dev_snp[l].op := op;
  host_dev_snp[l].after_grant := host_dev_rsp[l].valid;
  if is_devmem(l) then
    host_dev_snp[l].way := WAY_UNCHECKED;
  else
    host_dev_snp[l].way := WAY_HOST;
  endif;
  host_snoop[l].active := true;
  host_snoop[l].op := op;
end;

procedure send_snp_rsp(l : line_t; op : snp_rsp_op_t; has_data : boolean; data : value_t);
begin
  assert !dev_host_snp_rsp[l].valid "snoop response slot already full";
  dev_host_snp_rsp[l].valid := true;
  dev_host_snp_rsp[l].op := op;
  dev_host_snp_rsp[l].has_data := has_data;
  if has_data then
    dev_host_snp_rsp[l].data := data;
  else
    undefine dev_host_snp_rsp[l].data;
  endif;
end;

procedure set_line(l : line_t; s : dev_state_t; data : value_t);
begin
  dev_state[l] := s;
  dev_data[l] := data;
end;

procedure drop_line(l : line_t);
begin
  dev_state[l] := DEV_I;
  undefine dev_data[l];
end;

procedure start_dev_write(l : line_t; data : value_t);
begin
  assert !dev_write[l].valid "second device memory write of one line";
  dev_write[l].valid := true;
  dev_write[l].data := data;
end;

procedure clear_mshr(l : line_t);
begin
  undefine mshr[l];
  mshr[l].phase := MSHR_IDLE;
end;

-- send the request the mshr needs, or read device memory on a device-bias line
procedure mshr_issue(l : line_t);
begin
  assert !line_busy(l) "miss sent while its line is in the eviction buffer";
  if device_bias(l) then
    mshr[l].phase := MSHR_DEVREAD;
    undefine mshr[l].asked;
  else
    assert dev_state[l] = DEV_I | dev_state[l] = DEV_S "miss on a line that is already owned";
    mshr[l].phase := MSHR_WAIT;
    if !mshr[l].want_write & !mshr[l].want_own then
      mshr[l].asked := RD_SHARED;
    elsif dev_state[l] = DEV_S then
      mshr[l].asked := UPGRADE;
    else
      mshr[l].asked := RD_OWN;
    endif;
    send_req(l, mshr[l].asked);
  endif;
end;

procedure mshr_allocate(l : line_t; write : boolean);
begin
  undefine mshr[l];
  mshr[l].want_write := write;
  mshr[l].want_own := false;
  if is_devmem(l) & flip = FLIP_TO_HOST then
    mshr[l].phase := MSHR_LOOKUP;
  else
    mshr_issue(l);
  endif;
end;

procedure end_flip();
begin
  flip := FLIP_NONE;
  loss_pending := false;
  for l : line_t do
    undefine owned[l];
    undefine acquired[l];
    undefine flushed[l];
  endfor;
end;

-- the page stays host bias and the lines already acquired stay E or M
procedure abort_flip();
begin
  assert flip = FLIP_TO_DEVICE "abort outside a flip to device bias";
  aborted := true;
  end_flip();
end;

-- a bank reports a lost line of the page to the tracker after a fixed delay
procedure record_loss(l : line_t);
begin
  if flip_to_device(l) then
    loss_pending := true;
  endif;
end;

procedure start_flip_to_host();
begin
  flip := FLIP_TO_HOST;
  aborted := false;
  for l : line_t do
    if is_devmem(l) then
      flushed[l] := false;
    endif;
  endfor;
end;

procedure init_state();
begin
  for l : line_t do
    drop_line(l);
    clear_mshr(l);
    undefine evict[l];
    evict[l].valid := false;
    undefine dev_write[l];
    dev_write[l].valid := false;
    undefine dev_host_req[l];
    dev_host_req[l].valid := false;
    undefine dev_host_wb[l];
    dev_host_wb[l].valid := false;
    undefine host_dev_rsp[l];
    host_dev_rsp[l].valid := false;
    host_dev_ack[l] := false;
    undefine host_dev_snp[l];
    host_dev_snp[l].valid := false;
    undefine dev_host_snp_rsp[l];
    dev_host_snp_rsp[l].valid := false;
    undefine host_snoop[l];
    host_snoop[l].active := false;
    dir[l] := DIR_I;
    cpu_state[l] := CPU_I;
    undefine cpu_data[l];
    mem[l] := 0;
  endfor;
  bias := BIAS_HOST;
  aborted := false;
  end_flip();
end;

startstate "device memory page"
begin
  line_class[0] := CLASS_DEVMEM;
  line_class[1] := CLASS_DEVMEM;
  init_state();
end;

-- a host memory line shares nothing with the page, so it is checked on its own
startstate "host memory line"
begin
  line_class[0] := CLASS_HOSTMEM;
  line_class[1] := CLASS_UNUSED;
  init_state();
end;

ruleset l : line_t do

  -- device requests
  rule "device write hit"
    is_used(l) & mshr[l].phase = MSHR_IDLE & dev_writable(dev_state[l])
  ==>
  begin
    write_line(l);
    dev_data[l] := 0;
    if dev_state[l] = DEV_E then
      dev_state[l] := DEV_M;
    elsif dev_state[l] = DEV_DC then
      dev_state[l] := DEV_DD;
    endif;
  end;

  -- a miss to a line in the eviction buffer waits for its write and WB_ACK
  rule "device read miss"
    is_used(l) & mshr[l].phase = MSHR_IDLE & !line_busy(l) & dev_state[l] = DEV_I
  ==>
  begin
    mshr_allocate(l, false);
  end;

  rule "device write miss"
    is_used(l) & mshr[l].phase = MSHR_IDLE & !line_busy(l) & !dev_writable(dev_state[l])
  ==>
  begin
    mshr_allocate(l, true);
  end;

  rule "device write joins chain"
    is_used(l) & (mshr[l].phase = MSHR_LOOKUP | mshr[l].phase = MSHR_WAIT | mshr[l].phase = MSHR_DEVREAD)
    & !mshr[l].want_write
  ==>
  begin
    mshr[l].want_write := true;
  end;

  -- victims, range invalidates and tag losses
  -- victim choice skips the page during a flip to device bias, so a drop there stands
  -- for a range invalidate or a tag loss
  rule "device drops line"
    is_used(l) & mshr[l].phase = MSHR_IDLE & !line_busy(l) & dev_valid(dev_state[l])
    & !unconverted(l)
  ==>
  begin
    if dev_state[l] = DEV_M & is_devmem(l) then
      evict[l].valid := true;
      evict[l].sent := false;
      evict[l].data := dev_data[l];
      start_dev_write(l, dev_data[l]);
    elsif dev_state[l] = DEV_M then
      evict[l].valid := true;
      evict[l].sent := true;
      evict[l].data := dev_data[l];
      send_wb(l, true, false, dev_data[l]);
    elsif dev_state[l] = DEV_DD then
      start_dev_write(l, dev_data[l]);
    endif;
    drop_line(l);
    record_loss(l);
  end;

  -- the device memory write of a range flush completes in this step
  rule "device range flush"
    is_used(l) & mshr[l].phase = MSHR_IDLE & !line_busy(l) & dev_dirty(dev_state[l])
    & !unconverted(l)
  ==>
  begin
    if dev_state[l] = DEV_DD then
      mem[l] := dev_data[l];
      dev_state[l] := DEV_DC;
    elsif is_devmem(l) then
      mem[l] := dev_data[l];
      dev_state[l] := DEV_E;
    else
      evict[l].valid := true;
      evict[l].sent := true;
      evict[l].data := dev_data[l];
      send_wb(l, true, true, dev_data[l]);
      dev_state[l] := DEV_E;
    endif;
  end;

  -- a host-bias victim of device memory sends its dataless WRITEBACK after the write response
  rule "device memory write completes"
    is_used(l) & dev_write[l].valid
  ==>
  begin
    mem[l] := dev_write[l].data;
    undefine dev_write[l];
    dev_write[l].valid := false;
    if evict[l].valid & !evict[l].sent then
      evict[l].sent := true;
      send_wb(l, false, false, 0);
    endif;
  end;

  -- host messages at the device
  rule "device takes grant"
    is_used(l) & host_dev_rsp[l].valid
  ==>
  begin
    assert mshr[l].phase = MSHR_WAIT "grant without a waiting MSHR";
    assert mshr[l].asked = RD_SHARED | host_dev_rsp[l].op != GRANT_S "GRANT_S for an ownership request";
    mshr[l].phase := MSHR_FILL;
    mshr[l].grant := host_dev_rsp[l].op;
    mshr[l].grant_has_data := host_dev_rsp[l].has_data;
    if host_dev_rsp[l].has_data then
      mshr[l].grant_data := host_dev_rsp[l].data;
    endif;
    host_dev_snp[l].after_grant := false;
    undefine host_dev_rsp[l];
    host_dev_rsp[l].valid := false;
  end;

  rule "device takes WB_ACK"
    is_used(l) & host_dev_ack[l]
  ==>
  begin
    assert evict[l].valid & evict[l].sent "WB_ACK without a sent WRITEBACK";
    undefine evict[l];
    evict[l].valid := false;
    host_dev_ack[l] := false;
  end;

  -- fill, chain apply and re-arm
  rule "device fill"
    is_used(l) & mshr[l].phase = MSHR_FILL
  ==>
  var
    data : value_t;
  begin
    if mshr[l].grant_has_data then
      data := mshr[l].grant_data;
    elsif mshr[l].asked = UPGRADE then
      assert dev_state[l] = DEV_S "dataless upgrade grant after the S copy was lost";
      data := dev_data[l];
    else
      assert is_devmem(l) "dataless grant for a host memory line";
      data := mem[l];
    endif;

    switch mshr[l].grant
      case GRANT_S: set_line(l, DEV_S, data);
      case GRANT_E: set_line(l, DEV_E, data);
      case GRANT_M: set_line(l, DEV_M, data);
    endswitch;

    if (mshr[l].want_write | mshr[l].want_own) & dev_state[l] = DEV_S then
      undefine mshr[l].grant;
      undefine mshr[l].grant_has_data;
      undefine mshr[l].grant_data;
      mshr_issue(l);
    else
      if mshr[l].want_write then
        write_line(l);
        set_line(l, DEV_M, 0);
      endif;
      if flip_to_device(l) & dev_writable(dev_state[l]) then
        owned[l] := true;
      endif;
      clear_mshr(l);
    endif;
  end;

  rule "device memory fill"
    is_used(l) & mshr[l].phase = MSHR_DEVREAD
  ==>
  begin
    set_line(l, DEV_DC, mem[l]);
    if mshr[l].want_write then
      write_line(l);
      set_line(l, DEV_DD, 0);
    endif;
    clear_mshr(l);
  end;

  -- misses to a page flipping to host bias wait for the table write
  rule "device bias lookup resolves"
    is_used(l) & mshr[l].phase = MSHR_LOOKUP & flip != FLIP_TO_HOST
  ==>
  begin
    mshr_issue(l);
  end;

  -- snoop bias check
  -- a host-bias check during a flip to device bias aborts the flip
  rule "snoop bias check"
    is_used(l) & host_dev_snp[l].valid & host_dev_snp[l].way = WAY_UNCHECKED
  ==>
  begin
    if device_bias(l) then
      host_dev_snp[l].way := WAY_DEVICE;
      if flip = FLIP_NONE then
        start_flip_to_host();
      endif;
    else
      host_dev_snp[l].way := WAY_HOST;
      if flip_to_device(l) then
        abort_flip();
      endif;
    endif;
  end;

  -- a host-bias snoop waits for any grant's fill and for a device memory write of its line
  rule "device answers host-bias snoop"
    is_used(l) & host_dev_snp[l].valid & host_dev_snp[l].way = WAY_HOST
    & !host_dev_snp[l].after_grant & !dev_write[l].valid
    & mshr[l].phase != MSHR_FILL
  ==>
  var
    op : snp_op_t;
    data : value_t;
  begin
    assert dev_state[l] != DEV_DC & dev_state[l] != DEV_DD "device-bias state on a host-bias snoop";
    op := host_dev_snp[l].op;
    undefine host_dev_snp[l];
    host_dev_snp[l].valid := false;

    if evict[l].valid then
      -- the cached copy is newer than the buffer after a write to a kept line
      if dev_valid(dev_state[l]) then
        data := dev_data[l];
      else
        data := evict[l].data;
      endif;
      if op = SNP_SHARED & dev_valid(dev_state[l]) then
        set_line(l, DEV_S, data);
        send_snp_rsp(l, RSP_S, true, data);
      else
        drop_line(l);
        send_snp_rsp(l, RSP_I, true, data);
      endif;
    elsif dev_state[l] = DEV_I then
      send_snp_rsp(l, RSP_I, false, 0);
    elsif op = SNP_INV then
      data := dev_data[l];
      send_snp_rsp(l, RSP_I, dev_state[l] = DEV_M, data);
      drop_line(l);
    else
      data := dev_data[l];
      send_snp_rsp(l, RSP_S, dev_state[l] = DEV_M, data);
      set_line(l, DEV_S, data);
    endif;
    record_loss(l);
  end;

  -- a device-bias snoop is answered from the line as for E or M and drops it. It waits
  -- for a device memory read or write of its line and never for a walk.
  rule "device answers device-bias snoop"
    is_used(l) & host_dev_snp[l].valid & host_dev_snp[l].way = WAY_DEVICE
    & !dev_write[l].valid & mshr[l].phase != MSHR_DEVREAD
  ==>
  begin
    assert !evict[l].valid "WRITEBACK entry for a device-bias line";
    assert mshr[l].phase != MSHR_FILL "grant fill beside a device-bias snoop";
    undefine host_dev_snp[l];
    host_dev_snp[l].valid := false;
    if dev_dirty(dev_state[l]) then
      send_snp_rsp(l, RSP_I, true, dev_data[l]);
    else
      send_snp_rsp(l, RSP_I, false, 0);
    endif;
    drop_line(l);
  end;

  -- host cpu
  rule "host cpu read miss"
    is_used(l) & !host_snoop[l].active & cpu_state[l] = CPU_I
  ==>
  begin
    if dir[l] = DIR_OWNER then
      send_snp(l, SNP_SHARED);
    else
      cpu_state[l] := CPU_S;
      cpu_data[l] := mem[l];
    endif;
  end;

  rule "host cpu write"
    is_used(l) & !host_snoop[l].active
  ==>
  begin
    if cpu_state[l] != CPU_M & dir[l] != DIR_I then
      send_snp(l, SNP_INV);
    else
      if cpu_state[l] = CPU_I then
        cpu_data[l] := mem[l];
      endif;
      cpu_state[l] := CPU_M;
      write_line(l);
      cpu_data[l] := 0;
    endif;
  end;

  rule "host cpu evict"
    is_used(l) & cpu_state[l] != CPU_I
  ==>
  begin
    if cpu_state[l] = CPU_M then
      mem[l] := cpu_data[l];
    endif;
    cpu_state[l] := CPU_I;
    undefine cpu_data[l];
  end;

  -- host home agent
  -- the data of an RSP_I answer is kept dirty in the cpu or written to memory
  ruleset keep_dirty : boolean do
    rule "host takes snoop response"
      is_used(l) & dev_host_snp_rsp[l].valid
      & (keep_dirty -> dev_host_snp_rsp[l].has_data & dev_host_snp_rsp[l].op = RSP_I)
    ==>
    begin
      assert host_snoop[l].active "snoop response without a snoop";
      assert host_snoop[l].op = SNP_SHARED | dev_host_snp_rsp[l].op = RSP_I "RSP_S to SNP_INV";
      if dev_host_snp_rsp[l].op = RSP_S then
        dir[l] := DIR_S;
      else
        dir[l] := DIR_I;
      endif;
      if keep_dirty then
        cpu_state[l] := CPU_M;
        cpu_data[l] := dev_host_snp_rsp[l].data;
      else
        if dev_host_snp_rsp[l].has_data then
          mem[l] := dev_host_snp_rsp[l].data;
        endif;
        if host_snoop[l].op = SNP_INV then
          cpu_state[l] := CPU_M;
        else
          cpu_state[l] := CPU_S;
        endif;
        cpu_data[l] := mem[l];
      endif;
      undefine host_snoop[l];
      host_snoop[l].active := false;
      undefine dev_host_snp_rsp[l];
      dev_host_snp_rsp[l].valid := false;
    end;
  endruleset;

  rule "host takes request"
    is_used(l) & dev_host_req[l].valid & !host_snoop[l].active
  ==>
  var
    data : value_t;
    dirty : boolean;
  begin
    dirty := cpu_state[l] = CPU_M;
    if dirty then
      data := cpu_data[l];
    else
      data := mem[l];
    endif;

    switch dev_host_req[l].op
      case RD_SHARED:
        assert dir[l] != DIR_OWNER | cpu_state[l] = CPU_I "host copy beside a device owner";
        if dirty then
          mem[l] := data;
          cpu_state[l] := CPU_S;
        endif;
        if cpu_state[l] = CPU_S then
          dir[l] := DIR_S;
          send_rsp(l, GRANT_S, !is_devmem(l), data);
        else
          dir[l] := DIR_OWNER;
          send_rsp(l, GRANT_E, !is_devmem(l), data);
        endif;

      case RD_OWN, UPGRADE:
        if dev_host_req[l].op = UPGRADE & dir[l] = DIR_S & !dirty then
          send_rsp(l, GRANT_E, false, 0);
        elsif dirty & !is_devmem(l) then
          send_rsp(l, GRANT_M, true, data);
        else
          mem[l] := data;
          send_rsp(l, GRANT_E, !is_devmem(l) | dev_host_req[l].op = UPGRADE, data);
        endif;
        dir[l] := DIR_OWNER;
        cpu_state[l] := CPU_I;
        undefine cpu_data[l];
    endswitch;

    undefine dev_host_req[l];
    dev_host_req[l].valid := false;
  end;

  -- a snoop answered from the eviction buffer may already have taken the data
  rule "host takes writeback"
    is_used(l) & dev_host_wb[l].valid & !host_dev_ack[l]
  ==>
  begin
    assert dev_host_wb[l].has_data = !is_devmem(l) "writeback data does not match the line class";
    if dir[l] = DIR_OWNER then
      if dev_host_wb[l].has_data then
        mem[l] := dev_host_wb[l].data;
      endif;
      if !dev_host_wb[l].keep then
        dir[l] := DIR_I;
      endif;
    endif;
    host_dev_ack[l] := true;
    undefine dev_host_wb[l];
    dev_host_wb[l].valid := false;
  end;

  -- host-to-device flip acquires each line it does not own, once
  rule "flip acquires line"
    flip_to_device(l) & !owned[l] & !acquired[l] & !dev_writable(dev_state[l]) & !line_busy(l)
    & (mshr[l].phase = MSHR_IDLE | (mshr[l].phase = MSHR_WAIT & !mshr[l].want_own))
  ==>
  begin
    acquired[l] := true;
    if mshr[l].phase = MSHR_IDLE then
      undefine mshr[l];
      mshr[l].want_write := false;
      mshr[l].want_own := true;
      mshr_issue(l);
    else
      mshr[l].want_own := true;
    endif;
  end;

  -- conversion walk after the commit
  rule "flip converts line"
    unconverted(l) & mshr[l].phase = MSHR_IDLE
  ==>
  begin
    if dev_state[l] = DEV_E then
      dev_state[l] := DEV_DC;
    else
      dev_state[l] := DEV_DD;
    endif;
  end;

  -- the walker passes over an mshr that waits for this flip's lookup
  rule "walker flushes line"
    is_devmem(l) & flip = FLIP_TO_HOST & !flushed[l]
    & (mshr[l].phase = MSHR_IDLE | mshr[l].phase = MSHR_LOOKUP)
  ==>
  begin
    assert dev_state[l] != DEV_S "host state on a device-bias line";
    if dev_dirty(dev_state[l]) then
      start_dev_write(l, dev_data[l]);
    endif;
    drop_line(l);
    flushed[l] := true;
  end;

endruleset;

-- page flips
rule "flip to device starts"
  is_devmem(0) & flip = FLIP_NONE & bias = BIAS_HOST
==>
begin
  flip := FLIP_TO_DEVICE;
  aborted := false;
  for l : line_t do
    if is_devmem(l) then
      owned[l] := dev_writable(dev_state[l]);
      acquired[l] := false;
    endif;
  endfor;
  if page_snoop_checked() then
    abort_flip();
  endif;
end;

rule "tracker takes loss report"
  loss_pending
==>
begin
  abort_flip();
end;

-- one step once every line is owned and no loss report is on its way
rule "flip to device commits"
  is_devmem(0) & flip = FLIP_TO_DEVICE & !loss_pending
  & forall l : line_t do is_devmem(l) -> owned[l] endforall
==>
begin
  bias := BIAS_DEVICE;
  end_flip();
end;

rule "flip to host starts"
  is_devmem(0) & flip = FLIP_NONE & bias = BIAS_DEVICE
==>
begin
  start_flip_to_host();
end;

rule "flip to host writes the table"
  flip = FLIP_TO_HOST
  & forall l : line_t do is_devmem(l) -> flushed[l] & !dev_write[l].valid endforall
==>
begin
  bias := BIAS_HOST;
  end_flip();
end;

-- properties
invariant "one writable copy"
  forall l : line_t do
    (dev_writable(dev_state[l]) -> cpu_state[l] = CPU_I)
    & (cpu_state[l] = CPU_M -> dev_state[l] = DEV_I)
  endforall;

invariant "every copy holds the latest write"
  forall l : line_t do
    (dev_valid(dev_state[l]) -> dev_data[l] = 0)
    & (cpu_state[l] != CPU_I -> cpu_data[l] = 0)
  endforall;

invariant "host records device ownership"
  forall l : line_t do
    (dev_writable(dev_state[l]) -> dir[l] = DIR_OWNER)
    & (dev_state[l] = DEV_S -> dir[l] != DIR_I)
  endforall;

invariant "line state matches page bias"
  forall l : line_t do
    (device_bias(l) -> dev_state[l] != DEV_S)
    & (device_bias(l) & flip != FLIP_TO_HOST -> cpu_state[l] = CPU_I & dir[l] = DIR_OWNER)
    & (!device_bias(l) -> dev_state[l] != DEV_DC & dev_state[l] != DEV_DD)
  endforall;

invariant "a flip to device bias keeps each line it owns"
  forall l : line_t do
    flip_to_device(l) & !loss_pending
    -> (owned[l] -> dev_writable(dev_state[l]) & mshr[l].phase = MSHR_IDLE & !line_busy(l))
       & (acquired[l] & mshr[l].phase = MSHR_IDLE -> owned[l])
  endforall;

-- scenarios the run must reach
cover "snoop waits for a GRANT_S fill"
  exists l : line_t do
    host_dev_snp[l].valid & !host_dev_snp[l].after_grant
    & mshr[l].phase = MSHR_FILL & mshr[l].grant = GRANT_S
  endexists;

cover "snoop meets an outstanding UPGRADE"
  exists l : line_t do
    host_dev_snp[l].valid & mshr[l].phase = MSHR_WAIT
    & mshr[l].asked = UPGRADE & dev_state[l] = DEV_S
  endexists;

cover "UPGRADE granted with data"
  exists l : line_t do
    mshr[l].phase = MSHR_FILL & mshr[l].asked = UPGRADE & mshr[l].grant_has_data
  endexists;

cover "kept line written before WB_ACK"
  exists l : line_t do
    evict[l].valid & dev_state[l] = DEV_M
  endexists;

cover "snoop answered from the eviction buffer"
  exists l : line_t do
    evict[l].valid & dev_host_snp_rsp[l].valid
  endexists;

cover "writeback reaches the host after a snoop took the line"
  exists l : line_t do
    dev_host_wb[l].valid & dir[l] != DIR_OWNER
  endexists;

cover "WRITEBACK taken while a snoop to its line is outstanding"
  exists l : line_t do
    host_dev_ack[l] & host_snoop[l].active
  endexists;

cover "host-bias snoop waits for the device memory write of a victim"
  exists l : line_t do
    host_dev_snp[l].valid & host_dev_snp[l].way = WAY_HOST & dev_write[l].valid
    & evict[l].valid & !evict[l].sent
  endexists;

cover "device-bias snoop waits for a device memory write"
  exists l : line_t do
    host_dev_snp[l].valid & host_dev_snp[l].way = WAY_DEVICE & dev_write[l].valid
  endexists;

cover "device-bias snoop answered with data"
  exists l : line_t do
    dev_host_snp_rsp[l].valid & dev_host_snp_rsp[l].has_data & device_bias(l)
  endexists;

cover "host keeps the data of a device-bias snoop answer"
  exists l : line_t do
    device_bias(l) & cpu_state[l] = CPU_M & mem[l] != 0
  endexists;

cover "snoop answered while its line's MSHR waits for the lookup"
  exists l : line_t do
    dev_host_snp_rsp[l].valid & mshr[l].phase = MSHR_LOOKUP
  endexists;

cover "miss waits for the table write with the host holding its line"
  exists l : line_t do
    flip = FLIP_TO_HOST & mshr[l].phase = MSHR_LOOKUP & cpu_state[l] = CPU_M
  endexists;

cover "walker passes an MSHR waiting on the lookup"
  exists l : line_t do
    flip = FLIP_TO_HOST & flushed[l] & mshr[l].phase = MSHR_LOOKUP
  endexists;

cover "device-bias snoop answered after the table write"
  exists l : line_t do
    host_dev_snp[l].valid & host_dev_snp[l].way = WAY_DEVICE & !device_bias(l)
  endexists;

cover "snoop checked before the flip to device bias starts"
  aborted & flip = FLIP_NONE & bias = BIAS_HOST
  & exists l : line_t do
      host_dev_snp[l].valid & host_dev_snp[l].way = WAY_HOST
      & (mshr[l].phase = MSHR_FILL | host_dev_snp[l].after_grant)
    endexists;

cover "flip to device bias aborted with every line owned"
  aborted & flip = FLIP_NONE & bias = BIAS_HOST
  & forall l : line_t do is_devmem(l) -> dev_writable(dev_state[l]) | host_dev_snp[l].valid endforall;

cover "owned line written while the flip to device runs"
  exists l : line_t do
    flip_to_device(l) & mshr[l].phase = MSHR_IDLE & dev_state[l] = DEV_M
  endexists;

cover "unconverted M line after the commit"
  exists l : line_t do
    unconverted(l) & dev_state[l] = DEV_M & flip = FLIP_NONE
  endexists;

cover "snoop to an unconverted line"
  exists l : line_t do
    host_dev_snp[l].valid & host_dev_snp[l].way = WAY_DEVICE & unconverted(l)
  endexists;

liveness "every request, snoop and flip completes"
  flip = FLIP_NONE
  & forall l : line_t do
      mshr[l].phase = MSHR_IDLE & !line_busy(l)
      & !dev_host_req[l].valid & !dev_host_wb[l].valid
      & !host_dev_rsp[l].valid & !host_dev_ack[l]
      & !host_snoop[l].active
    endforall;
