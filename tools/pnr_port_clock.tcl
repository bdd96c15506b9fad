# The virtual clock of the port delays follows the clock tree from here on.
# laypnr keeps the setting in the database for the later steps.
align_virtual_clocks -follow
