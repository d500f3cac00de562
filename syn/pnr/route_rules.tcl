# Right-way wires on the tracks of M8, as the kit sets for M2 to M7

# Without this rule the router closes a one-track gap between an M7 wire and
# an M8 wire with a short wrong-way piece of M8 and lands the via on it. The
# via's 54 nm M8 enclosure then steps 7 nm past the 40 nm piece on each side,
# under the 40 nm minimum step. The rule only takes a freedom from the router,
# so every rule of the kit is still checked.
set layer [[ord::get_db_tech] findLayer M8]
$layer setRightWayOnGridOnly 1
$layer setRectOnly 1
