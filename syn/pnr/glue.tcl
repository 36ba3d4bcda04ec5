# Parts of a glue layout as ports

# Each instance of a part is taken out, and its connections become inputs
# and outputs of the glue, which the SDC budgets like any other port, as it
# does the ports of a part laid out alone. The clock of a part is dropped,
# because the glue only passes it on.
foreach part $::env(PNR_PARTS) {
  expose -evert -sep __ $::env(DESIGN_NAME)/t:$part
}
delete -port $::env(DESIGN_NAME)/w:*__i_clk
hierarchy -check -top $::env(DESIGN_NAME)
