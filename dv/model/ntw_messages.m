const
  NUM_LINES : 2;
  MAX_AGE : 2;

type
  line_t : 0..NUM_LINES-1;
  value_t : 0..MAX_AGE;

  line_class_t : enum { CLASS_DEVMEM, CLASS_HOSTMEM, CLASS_UNUSED };

  dev_state_t : enum { DEV_I, DEV_S, DEV_E, DEV_M, DEV_DC, DEV_DD };
  dir_state_t : enum { DIR_I, DIR_S, DIR_OWNER };
  cpu_state_t : enum { CPU_I, CPU_S, CPU_M };
  bias_t : enum { BIAS_HOST, BIAS_DEVICE };
  flip_t : enum { FLIP_NONE, FLIP_TO_HOST, FLIP_TO_DEVICE };

  req_op_t : enum { RD_SHARED, RD_OWN, UPGRADE, WRITEBACK };
  rsp_op_t : enum { GRANT_S, GRANT_E, GRANT_M, WB_ACK };
  snp_op_t : enum { SNP_INV, SNP_SHARED };
  snp_rsp_op_t : enum { RSP_I, RSP_S };
  mshr_phase_t : enum { MSHR_IDLE, MSHR_LOOKUP, MSHR_WAIT, MSHR_FILL, MSHR_DEVREAD };

  req_t : record
    valid : boolean;
    op : req_op_t;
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

  evict_t : record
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

  bias : bias_t;
  flip : flip_t;
  flushed : array [line_t] of boolean;
  snoop_flush : array [line_t] of boolean;
  owned : array [line_t] of boolean;
  completing : boolean;
  checked : array [line_t] of boolean;

  dev_host_req : array [line_t] of req_t;
  host_dev_rsp : array [line_t] of rsp_t;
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

function line_flushed(l : line_t) : boolean;
begin
  return flip = FLIP_TO_HOST & flushed[l];
end;

function device_bias(l : line_t) : boolean;
begin
  return is_devmem(l) & bias = BIAS_DEVICE;
end;

-- snoops and misses to the page wait while the completion step holds it
function page_held(l : line_t) : boolean;
begin
  return is_devmem(l) & completing;
end;

function dev_valid(s : dev_state_t) : boolean;
begin
  return s != DEV_I;
end;

function dev_writable(s : dev_state_t) : boolean;
begin
  return s = DEV_E | s = DEV_M | s = DEV_DC | s = DEV_DD;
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
  age(mshr[l].grant_data);
  age(dev_host_req[l].data);
  age(host_dev_rsp[l].data);
  age(dev_host_snp_rsp[l].data);
end;

-- channel helpers
procedure send_req(l : line_t; op : req_op_t; has_data : boolean; keep : boolean; data : value_t);
begin
  assert !dev_host_req[l].valid "request slot already full";
  dev_host_req[l].valid := true;
  dev_host_req[l].op := op;
  dev_host_req[l].has_data := has_data;
  dev_host_req[l].keep := keep;
  if has_data then
    dev_host_req[l].data := data;
  else
    undefine dev_host_req[l].data;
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
  host_dev_snp[l].after_grant := host_dev_rsp[l].valid & host_dev_rsp[l].op != WB_ACK;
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

procedure clear_mshr(l : line_t);
begin
  undefine mshr[l];
  mshr[l].phase := MSHR_IDLE;
end;

-- send the request the mshr needs, or read device memory on a device-bias line
procedure mshr_issue(l : line_t);
begin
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
    send_req(l, mshr[l].asked, false, false, 0);
  endif;
end;

procedure mshr_allocate(l : line_t; write : boolean);
begin
  undefine mshr[l];
  mshr[l].want_write := write;
  mshr[l].want_own := false;
  if is_devmem(l) & (flip = FLIP_TO_HOST | completing) then
    mshr[l].phase := MSHR_LOOKUP;
  else
    mshr_issue(l);
  endif;
end;

procedure init_state();
begin
  for l : line_t do
    drop_line(l);
    clear_mshr(l);
    undefine evict[l];
    evict[l].valid := false;
    undefine dev_host_req[l];
    dev_host_req[l].valid := false;
    undefine host_dev_rsp[l];
    host_dev_rsp[l].valid := false;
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
    undefine owned[l];
    undefine flushed[l];
    snoop_flush[l] := false;
    undefine checked[l];
  endfor;
  bias := BIAS_HOST;
  flip := FLIP_NONE;
  completing := false;
end;

procedure start_flip_to_host();
begin
  flip := FLIP_TO_HOST;
  for l : line_t do
    if is_devmem(l) then
      flushed[l] := false;
    endif;
  endfor;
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

  rule "device read miss"
    is_used(l) & mshr[l].phase = MSHR_IDLE & !evict[l].valid & dev_state[l] = DEV_I
  ==>
  begin
    mshr_allocate(l, false);
  end;

  rule "device write miss"
    is_used(l) & mshr[l].phase = MSHR_IDLE & !evict[l].valid & !dev_writable(dev_state[l])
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

  -- victims and range maintenance
  rule "device evict"
    is_used(l) & mshr[l].phase = MSHR_IDLE & !evict[l].valid & dev_valid(dev_state[l])
  ==>
  begin
    if dev_state[l] = DEV_M then
      evict[l].valid := true;
      evict[l].data := dev_data[l];
      if is_devmem(l) then
        mem[l] := dev_data[l];
        send_req(l, WRITEBACK, false, false, 0);
      else
        send_req(l, WRITEBACK, true, false, dev_data[l]);
      endif;
      if flip = FLIP_TO_DEVICE & is_devmem(l) then
        owned[l] := false;
      endif;
    elsif dev_state[l] = DEV_DD then
      mem[l] := dev_data[l];
    endif;
    drop_line(l);
  end;

  rule "device range flush"
    is_used(l) & mshr[l].phase = MSHR_IDLE & !evict[l].valid
    & (dev_state[l] = DEV_M | dev_state[l] = DEV_DD)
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
      evict[l].data := dev_data[l];
      send_req(l, WRITEBACK, true, true, dev_data[l]);
      dev_state[l] := DEV_E;
    endif;
  end;

  -- host responses at the device
  rule "device takes response"
    is_used(l) & host_dev_rsp[l].valid
  ==>
  begin
    if host_dev_rsp[l].op = WB_ACK then
      assert evict[l].valid "WB_ACK without an eviction entry";
      undefine evict[l];
      evict[l].valid := false;
    else
      assert mshr[l].phase = MSHR_WAIT "grant without a waiting MSHR";
      assert mshr[l].asked = RD_SHARED | host_dev_rsp[l].op != GRANT_S "GRANT_S for an ownership request";
      mshr[l].phase := MSHR_FILL;
      mshr[l].grant := host_dev_rsp[l].op;
      mshr[l].grant_has_data := host_dev_rsp[l].has_data;
      if host_dev_rsp[l].has_data then
        mshr[l].grant_data := host_dev_rsp[l].data;
      endif;
      host_dev_snp[l].after_grant := false;
    endif;
    undefine host_dev_rsp[l];
    host_dev_rsp[l].valid := false;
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
      if flip = FLIP_TO_DEVICE & !completing & is_devmem(l) & dev_writable(dev_state[l]) then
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

  -- a page flipping to device bias stays host bias for misses until the completion step
  rule "device bias lookup resolves"
    is_used(l) & mshr[l].phase = MSHR_LOOKUP & flip != FLIP_TO_HOST & !completing
  ==>
  begin
    mshr_issue(l);
  end;

  -- snoops at the device; a snoop to a device-bias page, or to a page already flipping to
  -- host bias, has its own line flushed ahead of the rest of the page, and the page stays
  -- flipping until that snoop is answered
  rule "snoop takes the device-bias way"
    is_used(l) & host_dev_snp[l].valid & !host_dev_snp[l].after_grant
    & device_bias(l) & !snoop_flush[l]
  ==>
  begin
    if flip = FLIP_NONE then
      start_flip_to_host();
    endif;
    snoop_flush[l] := true;
  end;

  rule "device answers snoop"
    is_used(l) & host_dev_snp[l].valid & !host_dev_snp[l].after_grant & !page_held(l)
    & (device_bias(l) -> snoop_flush[l])
    & (snoop_flush[l] -> line_flushed(l))
    & (!snoop_flush[l] & !evict[l].valid -> mshr[l].phase != MSHR_FILL)
  ==>
  var
    op : snp_op_t;
    data : value_t;
  begin
    op := host_dev_snp[l].op;
    undefine host_dev_snp[l];
    host_dev_snp[l].valid := false;

    if snoop_flush[l] then
      assert dev_state[l] = DEV_I "device-bias line kept after its flush";
      send_snp_rsp(l, RSP_I, false, 0);
      snoop_flush[l] := false;
    elsif evict[l].valid then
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
    else
      -- DC and DD left by a completion step that was given up stand for E and M
      assert (dev_state[l] != DEV_DC & dev_state[l] != DEV_DD) | flip = FLIP_TO_DEVICE
        "device-bias state on a host-bias line";
      if dev_state[l] = DEV_I then
        send_snp_rsp(l, RSP_I, false, 0);
      elsif op = SNP_INV then
        data := dev_data[l];
        send_snp_rsp(l, RSP_I, dev_state[l] = DEV_M | dev_state[l] = DEV_DD, data);
        drop_line(l);
      else
        data := dev_data[l];
        send_snp_rsp(l, RSP_S, dev_state[l] = DEV_M | dev_state[l] = DEV_DD, data);
        set_line(l, DEV_S, data);
      endif;
    endif;

    if flip = FLIP_TO_DEVICE & is_devmem(l) then
      owned[l] := false;
    endif;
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
  rule "host takes snoop response"
    is_used(l) & dev_host_snp_rsp[l].valid
  ==>
  begin
    assert host_snoop[l].active "snoop response without a snoop";
    assert host_snoop[l].op = SNP_SHARED | dev_host_snp_rsp[l].op = RSP_I "RSP_S to SNP_INV";
    if dev_host_snp_rsp[l].has_data then
      mem[l] := dev_host_snp_rsp[l].data;
    endif;
    if dev_host_snp_rsp[l].op = RSP_S then
      dir[l] := DIR_S;
    else
      dir[l] := DIR_I;
    endif;
    if host_snoop[l].op = SNP_INV then
      cpu_state[l] := CPU_M;
    else
      cpu_state[l] := CPU_S;
    endif;
    cpu_data[l] := mem[l];
    undefine host_snoop[l];
    host_snoop[l].active := false;
    undefine dev_host_snp_rsp[l];
    dev_host_snp_rsp[l].valid := false;
  end;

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

      case WRITEBACK:
        assert dev_host_req[l].has_data = !is_devmem(l) "writeback data does not match the line class";
        -- a snoop answered from the eviction buffer already took the data
        if dir[l] = DIR_OWNER then
          if dev_host_req[l].has_data then
            mem[l] := dev_host_req[l].data;
          endif;
          if !dev_host_req[l].keep then
            dir[l] := DIR_I;
          endif;
        endif;
        send_rsp(l, WB_ACK, false, 0);
    endswitch;

    undefine dev_host_req[l];
    dev_host_req[l].valid := false;
  end;

  -- host-to-device flip acquires each line of the page
  rule "flip acquires line"
    is_used(l) & is_devmem(l) & flip = FLIP_TO_DEVICE & !completing & !owned[l] & !evict[l].valid
    & mshr[l].phase != MSHR_LOOKUP
    & (mshr[l].phase = MSHR_IDLE | !mshr[l].want_own)
  ==>
  begin
    if mshr[l].phase = MSHR_IDLE & dev_writable(dev_state[l]) then
      owned[l] := true;
    elsif mshr[l].phase = MSHR_IDLE then
      undefine mshr[l];
      mshr[l].want_write := false;
      mshr[l].want_own := true;
      mshr_issue(l);
    else
      mshr[l].want_own := true;
    endif;
  end;

endruleset;

-- page flips
rule "flip to device starts"
  is_devmem(0) & flip = FLIP_NONE & bias = BIAS_HOST
==>
begin
  flip := FLIP_TO_DEVICE;
  for l : line_t do
    if is_devmem(l) then
      owned[l] := false;
    endif;
  endfor;
end;

-- the completion step holds the page's snoops and misses while it checks every line
rule "flip completion starts"
  is_devmem(0) & flip = FLIP_TO_DEVICE & !completing
  & forall l : line_t do is_devmem(l) -> owned[l] endforall
==>
begin
  completing := true;
  for l : line_t do
    if is_devmem(l) then
      checked[l] := false;
    endif;
  endfor;
end;

-- the step never waits: a line with a request or a victim in flight, or without an owned
-- state, is lost
ruleset l : line_t do
  rule "flip completion checks line"
    is_used(l) & is_devmem(l) & completing & !checked[l]
  ==>
  begin
    checked[l] := true;
    if mshr[l].phase != MSHR_IDLE | evict[l].valid | !dev_writable(dev_state[l]) then
      owned[l] := false;
    elsif dev_state[l] = DEV_E then
      dev_state[l] := DEV_DC;
    elsif dev_state[l] = DEV_M then
      dev_state[l] := DEV_DD;
    endif;
  end;
endruleset;

rule "flip completion ends"
  is_devmem(0) & completing & forall l : line_t do is_devmem(l) -> checked[l] endforall
==>
begin
  completing := false;
  for l : line_t do
    undefine checked[l];
  endfor;
  if forall l : line_t do is_devmem(l) -> owned[l] endforall then
    for l : line_t do
      undefine owned[l];
    endfor;
    bias := BIAS_DEVICE;
    flip := FLIP_NONE;
  endif;
end;

rule "flip to host starts"
  is_devmem(0) & flip = FLIP_NONE & bias = BIAS_DEVICE
==>
begin
  start_flip_to_host();
end;

-- snooped lines are flushed ahead of the walk, so the walker order is left free
-- an mshr waiting on this flip's lookup has sent nothing, so the walker passes it
ruleset l : line_t do
  rule "walker flushes line"
    flip = FLIP_TO_HOST & is_devmem(l) & !flushed[l]
    & (mshr[l].phase = MSHR_IDLE | mshr[l].phase = MSHR_LOOKUP)
  ==>
  begin
    assert dev_state[l] = DEV_I | dev_state[l] = DEV_DC | dev_state[l] = DEV_DD "host state on a device-bias line";
    if dev_state[l] = DEV_DD then
      mem[l] := dev_data[l];
    endif;
    drop_line(l);
    flushed[l] := true;
  end;
endruleset;

rule "flip to host completes"
  flip = FLIP_TO_HOST
  & forall l : line_t do (is_devmem(l) -> flushed[l]) & !snoop_flush[l] endforall
==>
begin
  for l : line_t do
    undefine flushed[l];
  endfor;
  bias := BIAS_HOST;
  flip := FLIP_NONE;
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
    (device_bias(l) -> dev_state[l] = DEV_I | dev_state[l] = DEV_DC | dev_state[l] = DEV_DD)
    & (device_bias(l) & line_flushed(l) -> dev_state[l] = DEV_I)
    & (device_bias(l) & !line_flushed(l) -> cpu_state[l] = CPU_I)
    & (!device_bias(l) & flip != FLIP_TO_DEVICE -> dev_state[l] != DEV_DC & dev_state[l] != DEV_DD)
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
    dev_host_req[l].valid & dev_host_req[l].op = WRITEBACK & dir[l] != DIR_OWNER
  endexists;

cover "snoop to a device-bias page flips it"
  exists l : line_t do
    flip = FLIP_TO_HOST & host_dev_snp[l].valid & device_bias(l)
  endexists;

cover "snoop answered before the rest of its page is flushed"
  exists l : line_t do
    flip = FLIP_TO_HOST & dev_host_snp_rsp[l].valid
    & exists m : line_t do is_devmem(m) & !flushed[m] endexists
  endexists;

cover "miss waits between a device-bias snoop answer and the table write"
  exists l : line_t do
    flip = FLIP_TO_HOST & line_flushed(l) & mshr[l].phase = MSHR_LOOKUP
    & !host_snoop[l].active
  endexists;

cover "walker passes an MSHR waiting on the lookup"
  exists l : line_t do
    line_flushed(l) & mshr[l].phase = MSHR_LOOKUP
  endexists;

cover "host takes a line during a flip to device"
  exists l : line_t do
    flip = FLIP_TO_DEVICE & is_devmem(l) & cpu_state[l] = CPU_M
  endexists;

cover "completion step given up with a line moved"
  exists l : line_t do
    flip = FLIP_TO_DEVICE & !completing & is_devmem(l) & dev_state[l] = DEV_DD
  endexists;

cover "owned line written while the flip to device runs"
  exists l : line_t do
    flip = FLIP_TO_DEVICE & is_devmem(l) & owned[l] & mshr[l].phase = MSHR_IDLE
    & dev_state[l] = DEV_M
  endexists;

liveness "every request, snoop and flip completes"
  flip = FLIP_NONE
  & forall l : line_t do
      mshr[l].phase = MSHR_IDLE & !evict[l].valid
      & !dev_host_req[l].valid & !host_dev_rsp[l].valid
      & !host_snoop[l].active
    endforall;
