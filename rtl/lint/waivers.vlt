`verilator_config

// unit ports kept for statistics that the top does not count yet are waived per file below
