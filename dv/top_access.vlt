`verilator_config
// The scrub smoke tests read the scrub unit's walk state by name
public_flat_rd -module "qdc_scrub" -var "state_q"
public_flat_rd -module "qdc_scrub" -var "pos_q"
public_flat_rd -module "qdc_scrub" -var "passes_q"
public_flat_rd -module "qdc_scrub" -var "line_q"
