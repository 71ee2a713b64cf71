# the obstructions over the macro pins only steer the router, so they go
# once the nets are routed
foreach obstruction $::macro_pin_strips {
  odb::dbObstruction_destroy $obstruction
}
