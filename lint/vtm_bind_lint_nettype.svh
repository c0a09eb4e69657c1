// `default_nettype none for the bind check (lint/vtm_bind_lint.py): read first, it makes every
// implicit net of the design and its checkers an error.
`default_nettype none
