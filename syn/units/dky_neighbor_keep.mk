# The edge bits from the adjacent chips have a minimum delay of 0, and their hold at the
# boundary registers came out 2.4 ps short at the fast corner after routing, where the repair
# had left it at zero on the estimated wires
export HOLD_SLACK_MARGIN = 10
