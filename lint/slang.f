// slang options for every lint run
--std latest
-Wextra
-Werror
--error-limit 0
