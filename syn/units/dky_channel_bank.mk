# Register-to-register hold came out 0.5 ps short at the fast corner after routing, where the
# repair had left it at zero on the estimated wires
export HOLD_SLACK_MARGIN = 10
