# Mutant M02 against the original Gather, both seen as the solver uses them.
# Run from a folder holding gold/ and gate/, each a copy of rtl/ and dv/.
# Only the charge sum stays an output, because the changed line reaches no
# other output of the Gather.

[gold]
read_slang -D SYNTHESIS gold/rtl/gdb_pkg.sv gold/rtl/gdb_solver_pkg.sv gold/rtl/gdb_solver_gather.sv gold/dv/formal/fv_gather_charges.sv --top fv_gather_charges
prep -top fv_gather_charges
flatten
delete -port fv_gather_charges/o_* fv_gather_charges/o_charges %d
opt_clean -purge

[gate]
read_slang -D SYNTHESIS gate/rtl/gdb_pkg.sv gate/rtl/gdb_solver_pkg.sv gate/rtl/gdb_solver_gather.sv gate/dv/formal/fv_gather_charges.sv --top fv_gather_charges
prep -top fv_gather_charges
flatten
delete -port fv_gather_charges/o_* fv_gather_charges/o_charges %d
opt_clean -purge

# The guaranteed flag and the two charges differ by design, and only their
# sum is compared. The work flag is taken into the same partition, since the
# flags are related through it.
[match fv_gather_charges]
gold-nomatch u_gather.onu_guaranteed*
gate-nomatch u_gather.onu_guaranteed*
gold-nomatch u_gather.sharing_charge*
gate-nomatch u_gather.sharing_charge*
gold-nomatch u_gather.o_guaranteed
gate-nomatch u_gather.o_guaranteed
gold-nomatch u_gather.o_sharing_charge
gate-nomatch u_gather.o_sharing_charge
gold-nomatch u_gather.onu_work*
gate-nomatch u_gather.onu_work*
gold-nomatch guaranteed
gate-nomatch guaranteed
gold-nomatch sharing_charge
gate-nomatch sharing_charge

[strategy sat]
use sat
depth 10

[strategy pdr]
use sby
engine abc pdr
timeout 240
