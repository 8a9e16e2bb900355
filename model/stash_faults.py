#!/usr/bin/env python3
"""Write faulty copies of the stash model, each with the failure rumur must report."""

import sys

from atomics_faults import write_copies

FINAL_WHEN = """      if own & !trk[a].rdWait & !trk[a].wrWait & !trk[a].recWait
         & (trk[a].ordered | !IsWrite(trk[a].op))
         & (trk[a].phase = NoStash | trk[a].phase = StashDone) then"""

DATA_WHEN = """      if trk[a].phase = StashPulled & own & !trk[a].rdWait & !trk[a].recWait"""

FAULTS = {
    # the final op goes on T's CompAck, with the write's B still to come
    "final_before_write_b": (
        "B for an idle line",
        [
            (FINAL_WHEN, FINAL_WHEN.replace(
                "!trk[a].wrWait", "(!trk[a].wrWait | (trk[a].stash & trk[a].pulled))")),
        ],
    ),
    # a declined stash ends without waiting for the recall's entry write
    "declined_before_entry": (
        "miss finds no victim way",
        [
            (FINAL_WHEN, FINAL_WHEN.replace(
                "!trk[a].recWait", "(!trk[a].recWait | (trk[a].stash & !trk[a].pulled))")),
        ],
    ),
    # the target pulls while a request of its own for the line is outstanding
    "pull_beside_own_request": (
        'invariant "no copy beside the cache\'s own write" failed',
        [
            ("  return cache[c][a].st = I & cache[c][a].op = NoReq & !cache[c][a].pull;",
             "  return cache[c][a].st = I & !cache[c][a].pull;"),
        ],
    ),
    # the stash snoop goes in the write's own job even when that job snoops T
    "two_snoops_one_job": (
        "stash snoop to a target that still owes an answer",
        [
            ("""      if trk[a].rsp[t] then
        cover "stash snoop held for the target's answer to the write" true;
        trk[a].phase := StashHeld;
      else
        StashSnoop(a);
      endif;""", """      StashSnoop(a);"""),
        ],
    ),
    # CompData to T leaves before T's entry has been written by the recall
    "data_before_entry": (
        'invariant "inclusion" failed',
        [
            (DATA_WHEN, DATA_WHEN.replace(" & !trk[a].recWait", "")),
        ],
    ),
    # StashOnceShared grants E beside the sharers
    "shared_stash_grants_e": (
        'invariant "single writer" failed',
        [
            ("""      g := S;
    endif;
  endif;
  trk[a].grant := g;""", """      g := E;
    endif;
  endif;
  trk[a].grant := g;"""),
        ],
    ),
}


if __name__ == "__main__":
    write_copies(FAULTS, sys.argv[1], sys.argv[2])
