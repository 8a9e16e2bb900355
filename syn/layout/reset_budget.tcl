# Reset budget from clock tree synthesis on

# The synthesis constraints are read again whole, so the reset takes exactly
# the budget that synthesis timed it with. Every other line restates what the
# flow already holds.
source [file join [file dirname [info script]] .. gha.sdc]
