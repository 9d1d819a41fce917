# Hold repair left a registered output 2.4 ps short of the common 10 ps margin, and detailed
# routing took the rest, so the unit is repaired to 20 ps.
export HOLD_SLACK_MARGIN = 20
