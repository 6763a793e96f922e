include syn/syn.mk
