#!/usr/bin/env python3
"""Write faulty copies of the atomics model, each with the failure rumur must report."""

import pathlib
import sys

EXECUTE_WHEN = """      if !trk.done & operand[trk.req].got
         & (trk.passed | (trk.rdGot & forall c: Cache do !trk.rsp[c] endforall)) then"""

HOLD_CHECK = """  assert forall c: Cache do
           cache[c].st = I
           & !((cache[c].op = WriteBack | cache[c].op = Evict) & !cache[c].bufDone)
         endforall "an atomic executes while a cache holds the line";
"""

FAULTS = {
    # waits for the owner's answer and the read, not for the sharers
    "sharer_answer_skipped": (
        "an atomic executes while a cache holds the line",
        [
            (EXECUTE_WHEN, EXECUTE_WHEN.replace(
                "forall c: Cache do !trk.rsp[c] endforall", "OwnerAnswered()")),
            ("procedure Progress();", """function OwnerAnswered(): boolean;
begin
  if isundefined(trk.x) then
    return true;
  endif;
  return !trk.rsp[trk.x];
end;

procedure Progress();"""),
            ("""        if IsOwner(c) then
          HomeSnoop(c, SnpCleanInv);""", """        if IsOwner(c) then
          HomeSnoop(c, SnpCleanInv);
          trk.x := c;"""),
        ],
    ),
    # executes on the read and the operand alone; the hold check goes too,
    # so that the owner's later write shows as lost data
    "owner_answer_skipped": (
        'invariant "every copy holds the last write" failed',
        [
            (EXECUTE_WHEN, EXECUTE_WHEN.replace(
                "(trk.rdGot & forall c: Cache do !trk.rsp[c] endforall)", "trk.rdGot")),
            (HOLD_CHECK, ""),
        ],
    ),
    # a member that passes an owner's line writes it to memory as well
    "passing_member_writes": (
        "two memory accesses of one line in flight",
        [
            ("""    PopHead();
    InitTracker(queue.e[0].who, queue.e[0].op);""", """    if o then
      assert MemIdle() "two memory accesses of one line in flight";
      wrBusy := true;
      wrVal := v;
    endif;
    PopHead();
    InitTracker(queue.e[0].who, queue.e[0].op);"""),
        ],
    ),
    # executes on the owner's dirty data before its own read has returned
    "execute_before_read": (
        "two memory accesses of one line in flight",
        [
            (EXECUTE_WHEN, EXECUTE_WHEN.replace("(trk.rdGot &", "((trk.rdGot | trk.dGot) &")),
            ("""      trk.lineVal := trk.rdVal;
      trk.linePoison := trk.rdFail;""", """      trk.lineVal := trk.rdVal;
      trk.linePoison := trk.rdFail;
      trk.rdWait := false;"""),
        ],
    ),
    # an atomic from the recorded owner is refused and its tracker ends at once
    "owner_atomic_refused": (
        "WrData that no atomic expects",
        [
            ("""    if dir.ownerValid then
      cover "atomic from the recorded owner" dir.owner = r;
    endif;""", """    if dir.ownerValid then
      if dir.owner = r then
        ClearAtomic(r);
        operand[r].wait := false;
        operand[r].got := false;
        undefine operand[r].poison;
        PopHead();
        return;
      endif;
    endif;"""),
        ],
    ),
    # the member that ends a run writes a line that came from a failed read
    "failed_read_written": (
        'invariant "memory holds the last write when the line is at rest" failed',
        [
            ("""  elsif trk.linePoison & !trk.lineOwner then
    PopHead();
  else""", """  else"""),
        ],
    ),
}


def write_copies(faults, model, out_dir):
    """Write MODEL with each fault applied, and the message rumur must report."""
    source = pathlib.Path(model).read_text()
    out = pathlib.Path(out_dir)
    out.mkdir(parents=True, exist_ok=True)
    for name, (message, edits) in faults.items():
        text = source
        for old, new in edits:
            if text.count(old) != 1:
                sys.exit(f"{name} does not apply to {model}")
            text = text.replace(old, new)

        (out / f"{name}.m").write_text(text)
        (out / f"{name}.expect").write_text(message + "\n")


if __name__ == "__main__":
    write_copies(FAULTS, sys.argv[1], sys.argv[2])
