-- Offer, commit, refuse and withdrawal at the launch cycle, cycle by cycle, between the
-- regenerator and one link, for two broadcasts in a row (a time message and its
-- full-seconds message). The link answers with what it sees in the same cycle; with
-- LATE_LINK it may also answer one cycle after it saw the offer, which is the case the
-- specification forbids.

const
  LEAD: 4;          -- cycles from the offer to the launch cycle L
  GAP: 2;           -- idle cycles between two broadcasts (new lock and build)
  BROADCASTS: 2;
  LATE_LINK: false;

type
  cycle_t: 0..LEAD;
  count_t: 0..BROADCASTS;
  phase_t: enum { BUILD, OPEN, CLOSED, DONE };
  answer_t: enum { NONE, COMMIT, REFUSE };

var
  phase: phase_t;
  now: cycle_t;          -- cycles since the offer rose; L is at now = LEAD
  gap: 0..GAP;
  built: count_t;
  counted: count_t;      -- commit or refuse pulses of the regenerator
  launched: count_t;     -- broadcasts the link launched
  committed: count_t;    -- commits the regenerator took
  link_taken: boolean;   -- the link believes the current offer is its own
  link_saw: boolean;     -- the link saw tx_valid in the previous cycle

startstate
begin
  phase := BUILD;
  now := 0;
  gap := 0;
  built := 0;
  counted := 0;
  launched := 0;
  committed := 0;
  link_taken := false;
  link_saw := false;
end;

-- One clock edge. The link picks its answer for this cycle from what it sees.
ruleset answer: answer_t do
  rule "clock"
    phase != DONE
  ==>
  var valid: boolean;
  begin
    valid := phase = OPEN;

    -- link side: it answers an offer it sees, or with LATE_LINK one it saw last cycle
    if answer != NONE then
      if !(valid | (LATE_LINK & link_saw & phase = CLOSED)) | link_taken then
        return;
      endif;
      if answer = COMMIT then
        link_taken := true;
      endif;
    endif;
    link_saw := valid;

    -- regenerator side: answers count only in a cycle with tx_valid high
    if valid then
      if answer != NONE then
        counted := counted + 1;
        if answer = COMMIT then
          committed := committed + 1;
        endif;
        phase := CLOSED;
      elsif now = LEAD - 1 then
        counted := counted + 1;
        phase := CLOSED;
      endif;
    endif;

    -- time moves on; the link launches at L
    if phase = BUILD then
      if gap < GAP then
        gap := gap + 1;
      else
        gap := 0;
        phase := OPEN;
        now := 0;
        built := built + 1;
      endif;
    else
      now := now + 1;
      if now = LEAD then
        assert phase = CLOSED "offer still open at its launch cycle";
        if link_taken then
          launched := launched + 1;
          link_taken := false;
        endif;
        if built = BROADCASTS then
          phase := DONE;
        else
          phase := BUILD;
        endif;
      endif;
    endif;
  end;
end;

rule "finished"
  phase = DONE
==>
begin
end;

invariant "one answer per broadcast"
  counted <= built & (phase != DONE | counted = built);

invariant "launched only what was committed"
  launched <= committed & (phase != DONE | launched = committed);
