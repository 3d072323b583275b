# The cut ports of the five lane units pass configuration straight through a select to the
# filter, and the hold of those paths came out 1.3 ps short at the fast corner without a margin
export HOLD_SLACK_MARGIN = 10
