// ============================================================================
// agr_tsq_mailbox_bind.sv: mailbox checker on every agr_tsq_mailbox
// ============================================================================
bind agr_tsq_mailbox agr_tsq_mailbox_check u_mailbox_check (.*);
