# HOLD UNCERTAINTY AFTER THE CLOCK TREE
# Jitter moves the launch and capture edges of a same-edge check together, and from the clock
# tree on the skew is propagated rather than estimated, so the hold check keeps only 20 ps for
# what placement and extraction still move. Setup keeps the 50 ps of the unit constraints. The
# flow reads this file just before clock tree synthesis, whose hold repair follows the tree.
set_clock_uncertainty -hold 20 [get_clocks clk]
