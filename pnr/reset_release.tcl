# Reset paths back into timing
unset_path_exceptions -from $::reset_starts
