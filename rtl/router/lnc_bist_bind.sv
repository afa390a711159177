// Slot test engine checker attachment

bind lnc_bist lnc_bist_chk #(
    .SLOTS  (SLOTS),
    .SLOT_AW(SLOT_AW)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .take_valid    (bist.take_valid),
    .take_slot     (bist.take_slot),
    .take_cancel   (bist.take_cancel),
    .take_done     (bist.take_done),
    .return_valid  (bist.return_valid),
    .retire_valid  (bist.retire_valid),
    .retire_done   (bist.retire_done),
    .access_valid  (bist.access_valid),
    .access_slot   (bist.access_slot),
    .event_retired (event_retired),
    .retired       (retired_q),
    .current_valid (current_valid_q),
    .current_slot  (current_slot_q),
    .previous_valid(previous_valid_q),
    .previous_slot (previous_slot_q)
);
