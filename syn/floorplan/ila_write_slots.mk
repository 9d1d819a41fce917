# Setup is repaired to 50 ps of slack, to leave room for what detailed routing changes after the
# last repair on the paths between this unit's ports, which have little slack to spare.
export SETUP_SLACK_MARGIN = 50
