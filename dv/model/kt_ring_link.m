-- One ring link with a reset of either side at any point

const
  MESSAGES: 3;
  RESETS: 2;

  -- false gives the link without the rule
  NULL_FIRST: true;
  PHASE_CHECK: true;
  SETTLE: true;

type
  id_t: 0 .. MESSAGES;
  -- A null message is acknowledged and dropped. A COMMAND with id 0 is a
  -- power-on value of the data register.
  kind_t: enum { NULL_MSG, COMMAND };
  data_t: record
    kind: kind_t;
    id: id_t;
    phase: boolean;
  end;
  tx_state_t: enum { IDLE, LOADED, WAIT_ACK, WAIT_ACK_LOW };
  next_t: 1 .. MESSAGES + 1;

var
  -- Sender
  tx_reset: boolean;
  tx_settled: boolean;
  tx_state: tx_state_t;
  tx_null: boolean;
  req: boolean;
  data: data_t;
  tx_phase: boolean;
  ack_view: boolean;
  ack_rose: boolean;
  next_id: next_t;

  -- Receiver
  rx_reset: boolean;
  rx_settled: boolean;
  ack: boolean;
  req_view: boolean;
  req_rose: boolean;
  rx_phase: boolean;

  -- Checks
  delivered: array [id_t] of 0 .. 2;
  resets_left: 0 .. RESETS;

function sampling(): boolean;
begin
  return req_view & !ack & !rx_reset & rx_settled;
end;

-- No edge of either wire is still on its way through a synchronizer, and
-- the receiver is not about to answer a req it has seen
function quiet(): boolean;
begin
  return req_view = req & !req_rose & ack_view = ack & !ack_rose & !sampling();
end;

procedure load(d: data_t);
begin
  assert !sampling() "data is stable while the receiver can sample it";
  data := d;
  tx_state := LOADED;
end;

ruleset power_tx_phase: boolean; power_rx_phase: boolean; power_data_phase: boolean do
  startstate "power-on values in the registers that are not reset"
  begin
    tx_reset := true;
    tx_settled := false;
    tx_state := IDLE;
    tx_null := true;
    req := false;
    data.kind := COMMAND;
    data.id := 0;
    data.phase := power_data_phase;
    tx_phase := power_tx_phase;
    ack_view := false;
    ack_rose := false;
    next_id := 1;
    rx_reset := true;
    rx_settled := false;
    ack := false;
    req_view := false;
    req_rose := false;
    rx_phase := power_rx_phase;
    for i: id_t do delivered[i] := 0; end;
    resets_left := RESETS;
  end;
end;

-- Synchronizers. A sample may see the current level, or a high that was
-- raised and dropped since the last sample.
ruleset late: boolean do
  rule "receiver samples req"
    !rx_reset & (req_view != req | req_rose) & (!late | req_rose)
  ==>
  begin
    req_view := late | req;
    req_rose := false;
  end;

  rule "sender samples ack"
    !tx_reset & (ack_view != ack | ack_rose) & (!late | ack_rose)
  ==>
  begin
    ack_view := late | ack;
    ack_rose := false;
  end;
end;

-- Sender
rule "sender leaves reset"
  tx_reset
==>
begin
  tx_reset := false;
  tx_settled := !SETTLE;
  tx_null := NULL_FIRST;
  tx_phase := false;
end;

rule "sender settles"
  !tx_reset & !tx_settled & quiet()
==>
begin
  tx_settled := true;
end;

rule "sender loads"
  !tx_reset & tx_settled & tx_state = IDLE & !ack_view
  & (tx_null | next_id <= MESSAGES)
==>
var d: data_t;
begin
  tx_phase := !tx_phase;
  d.phase := tx_phase;
  if tx_null then
    d.kind := NULL_MSG;
    d.id := 0;
  else
    d.kind := COMMAND;
    d.id := next_id;
  end;
  load(d);
end;

-- req rises a cycle after the data, so the receiver never sees req before
-- the data it goes with, and only while the synchronized ack is low
rule "sender raises req"
  !tx_reset & tx_state = LOADED & !ack_view
==>
begin
  req := true;
  req_rose := true;
  tx_state := WAIT_ACK;
end;

rule "sender sees ack"
  !tx_reset & tx_settled & tx_state = WAIT_ACK & ack_view
==>
begin
  if data.kind = COMMAND then
    assert delivered[data.id] > 0 "an acknowledged message was taken";
    next_id := next_id + 1;
  end;
  tx_null := false;
  req := false;
  tx_state := WAIT_ACK_LOW;
end;

rule "sender sees ack fall"
  !tx_reset & tx_settled & tx_state = WAIT_ACK_LOW & !ack_view
==>
begin
  tx_state := IDLE;
end;

-- Receiver
rule "receiver leaves reset"
  rx_reset
==>
begin
  rx_reset := false;
  rx_settled := !SETTLE;
end;

rule "receiver settles"
  !rx_reset & !rx_settled
  & req_view = req & !req_rose & ack_view = ack & !ack_rose
==>
begin
  rx_settled := true;
end;

rule "receiver takes"
  sampling()
==>
begin
  if !PHASE_CHECK | data.phase != rx_phase then
    rx_phase := data.phase;
    if data.kind = COMMAND then
      assert data.id != 0 "a power-on value is never taken";
      assert delivered[data.id] = 0 "a message is taken once";
      delivered[data.id] := delivered[data.id] + 1;
    end;
  end;
  ack := true;
  ack_rose := true;
end;

rule "receiver drops ack"
  !rx_reset & rx_settled & ack & !req_view
==>
begin
  ack := false;
end;

-- Resets. Control state and the sender's phase reset, the data register and
-- the receiver's last phase keep their values.
rule "reset sender"
  !tx_reset & resets_left > 0
==>
begin
  resets_left := resets_left - 1;
  tx_reset := true;
  tx_state := IDLE;
  req := false;
  ack_view := false;
  ack_rose := false;
  -- A message that was not acknowledged is lost with the sender
  if next_id <= MESSAGES & data.kind = COMMAND & data.id = next_id then
    next_id := next_id + 1;
  end;
end;

rule "reset receiver"
  !rx_reset & resets_left > 0
==>
begin
  resets_left := resets_left - 1;
  rx_reset := true;
  ack := false;
  req_view := false;
  req_rose := false;
end;

rule "all sent"
  !tx_reset & !rx_reset & tx_settled & rx_settled & tx_state = IDLE
  & next_id > MESSAGES & !req & !ack & quiet()
==>
begin
end;

invariant "sequence numbers stay in range"
  next_id <= MESSAGES + 1;
