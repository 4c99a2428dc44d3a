source $::env(PLATFORM_DIR)/setRC.tcl

# -flow keeps the rules in force when a later step sources the platform values again
set_extraction_rules_file -flow $::env(RCX_RULES)
