rtl/journal/dcf_journal_pkg.sv
rtl/journal/dcf_journal_oldest.sv
rtl/journal/dcf_journal_table.sv
rtl/journal/dcf_journal_writer.sv
rtl/journal/dcf_journal_header.sv
rtl/journal/dcf_journal_barrier.sv
rtl/journal/dcf_journal_noslot.sv
rtl/journal/dcf_journal_again.sv
rtl/journal/dcf_journal.sv
