# The cut ports of the five lane units pass configuration straight through a select to the
# filter, and the hold of those paths came out 1.3 ps short at the fast corner without a margin
export HOLD_SLACK_MARGIN = 10

# Setup from the slot's pending prime to the filter's prime input came out 0.6 ps short at the
# slow corner after routing. The margin has the repair go further on that path.
export SETUP_SLACK_MARGIN = 20
