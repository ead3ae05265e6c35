# Tychy-PTA reference model
