# Router DRC against the platform's own abstracts

# Read the platform's cell and macro abstracts, without the layout's pin edge keep-out
read_lef $::env(RECHECK_TECH_LEF)
foreach lef $::env(RECHECK_LEFS) {
  read_lef $lef
}
read_def $::env(RECHECK_DEF)

# Check every routed wire again
detailed_route -check_only -output_drc $::env(RECHECK_REPORT)
