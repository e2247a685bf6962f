# Routed timing repair

# Repair setup and hold on the extracted routed wires
# The flow's last setup repair times estimated wires, and on the decoder the
# routed wires of its long input paths came out about 0.4 ns slower. laypnr's
# repair_routed_timing extracts the routed block, repairs it, routes the
# changed nets again and keeps a round only where it gains. Metal fill after
# this step took a further 0.07 ns from the X decoder, so the repair aims
# 0.05 ns over zero. The route step drops HOLD_SLACK_MARGIN from
# its environment, so the hold margin of the layout settings is repeated here.
set rules $::env(PLATFORM_DIR)/rcx_patterns.rules
puts "repair_routed: repair on extracted wires, rules $rules"
repair_routed_timing -rounds 2 -setup_margin 0.05 -hold_margin 0.2 \
  -extract_args "-ext_model_file $rules"
