# Design rules for the layout's synthesis
# Each register keeps its own polarity, so that eqcheck can pair them.
set_design_rules -same_polarity
