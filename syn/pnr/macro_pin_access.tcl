# The register-file macros get an M4 blockage over their whole area, as the platform's RAM views have.

# The fakeregfile views block M4 only from 100 nm inside the pin edge, and their M4 power
# stripes end 24 nm beyond the pins, so the router takes every pin next to a stripe as a
# spacing fault against the stripe. The fakeram7 views have the same pins and stripes under a
# blockage of the whole area and route clean, so we give the register files the same blockage.
# The router then treats the pins as reachable through the blockage, as it does for the RAMs.
set tech [ord::get_db_tech]
set layer [$tech findLayer M4]

foreach lib [[ord::get_db] getLibs] {
  foreach master [$lib getMasters] {
    if {[$master getType] ne "BLOCK" || ![string match fakeregfile* [$master getName]]} {
      continue
    }
    set covered 0
    foreach box [$master getObstructions] {
      if {[$box getTechLayer] eq $layer && [$box xMin] == 0 && [$box yMin] == 0} {
        set covered 1
      }
    }
    if {!$covered} {
      odb::dbBox_create $master $layer 0 0 [$master getWidth] [$master getHeight]
      puts "macro pin access: M4 blocked over [$master getName]"
    }
  }
}
