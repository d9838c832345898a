// the usual and the extra warnings, all fatal
-Wextra
-Werror
--error-limit 0

// a unique case keeps its default arm, so that synthesis gets a defined value for any
// code that no item names
-Wno-case-redundant-default
